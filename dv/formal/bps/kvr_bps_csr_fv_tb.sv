// -----------------------------------------------------------------------------
// kvr_bps_csr_fv_tb.sv : random run of the CSR proof harness in Verilator
// -----------------------------------------------------------------------------

module kvr_bps_csr_fv_tb
  import kvr_bps_pkg::*;
;

  localparam int unsigned Cycles     = 200000;
  localparam int unsigned ResetPause = 2000;

  logic clk;
  logic rst_ni;

  initial clk = 1'b0;
  always #5 clk = !clk;

  kvr_bps_axil_req_t req;
  kvr_bps_in_stat_t  in_stat;
  kvr_bps_check_t    check;
  logic              env_ok;
  logic [15:0]       checks;
  logic [ 8:0]       inv;
  logic [12:0]       cover_points;
  int unsigned       cover_count [13];
  int unsigned       errors;
  int unsigned       resets;
  logic              running;

  // The served flags are the only choice that meets the environment rule, so
  // the run takes them from the unit. The unit answers an EVENT read of an
  // empty FIFO before a new event, and a run that sees otherwise fails on the
  // environment check.
  kvr_bps_csr_fv_core u_core (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .axil_req_i    (req),
      .in_stat_i     (in_stat),
      .check_i       (check),
      .write_served_i(u_core.u_csr.write_exec),
      .read_served_i (u_core.u_csr.read_exec),
      .read_first_i  (1'b1),
      .env_ok_o      (env_ok),
      .check_o       (checks),
      .inv_o         (inv),
      .cover_o       (cover_points)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Addresses from the mapped words and a few unmapped ones
  function automatic logic [7:0] pick_address();
    logic [7:0] words[12] = '{8'h08, 8'h0C, 8'h18, 8'h1C, 8'h20, 8'h20, 8'h24, 8'h28,
                              8'h44, 8'h58, 8'h30, 8'h00};
    return words[$urandom_range(11)] | (($urandom_range(3) == 0) ? 8'($urandom_range(3)) : 8'd0);
  endfunction

  function automatic logic [31:0] pick_data(logic [5:0] word);
    if (word == 6'h0A) begin
      return ($urandom_range(3) == 0) ? 32'h1 : 32'h0;
    end
    return $urandom;
  endfunction

  int unsigned slip_rate;
  int unsigned read_rate;

  always @(posedge clk) begin
    logic       slip_x;
    logic       slip_y;
    logic       together;
    logic [7:0] address;

    slip_x = $urandom_range(99) < slip_rate;
    slip_y = $urandom_range(99) < slip_rate;

    // Phases of dense events and of dense reads
    if ($urandom_range(999) == 0) begin
      slip_rate <= ($urandom_range(3) == 0) ? $urandom_range(40) : $urandom_range(4);
      read_rate <= $urandom_range(90);
    end

    // Now and then a write and a read of one address presented together
    together = $urandom_range(7) == 0;
    address  = pick_address();
    if (!req.awvalid || u_core.axil_rsp.awready) begin
      req.awvalid <= together || $urandom_range(99) < read_rate / 2;
      req.awaddr  <= together ? address : pick_address();
    end
    if (!req.wvalid || u_core.axil_rsp.wready) begin
      req.wvalid <= together || $urandom_range(99) < read_rate / 2;
      req.wdata  <= pick_data(together ? address[7:2] : req.awaddr[7:2]);
      req.wstrb  <= 4'($urandom);
    end
    if (!req.arvalid || u_core.axil_rsp.arready) begin
      req.arvalid <= together || $urandom_range(99) < read_rate;
      req.araddr  <= together ? address : pick_address();
    end
    req.bready <= $urandom_range(3) != 0;
    req.rready <= $urandom_range(3) != 0;

    in_stat.busy    <= ($urandom_range(15) == 0) ? !in_stat.busy : in_stat.busy;
    in_stat.burst   <= $urandom_range(30) == 0;
    in_stat.symbol  <= $urandom_range(3) == 0;
    in_stat.framing <= $urandom_range(200) == 0;

    check.pilot      <= slip_x || slip_y || $urandom_range(9) == 0;
    check.slip_x     <= slip_x;
    check.slip_y     <= slip_y;
    check.quarters_x <= 2'($urandom);
    check.quarters_y <= 2'($urandom);
    check.index      <= 16'($urandom);
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_ni) begin
      if (!env_ok) begin
        $error("environment rule broken");
        errors <= errors + 1;
      end
      if (checks != '1 || inv != '1) begin
        $error("check %b, invariant %b", checks, inv);
        errors <= errors + 1;
      end
      for (int i = 0; i < 12; i++) begin
        cover_count[i] <= cover_count[i] + 32'(cover_points[i]);
      end
    end else if (checks[14:12] != '1) begin
      $error("reset check %b", checks[14:12]);
      errors <= errors + 1;
    end
    if (running) begin
      cover_count[12] <= cover_count[12] + 32'(cover_points[12]);
    end
  end

  // The reset falls between clock edges and rises after a falling edge, as an
  // asynchronous assertion with a synchronous release
  initial begin
    req       = '0;
    in_stat   = '0;
    check     = '0;
    slip_rate = 20;
    read_rate = 40;
    errors    = 0;
    resets    = 0;
    running   = 1'b0;
    rst_ni    = 1'b1;
    for (int i = 0; i < 13; i++) begin
      cover_count[i] = 0;
    end
    #1 rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni  = 1'b1;
    running = 1'b1;

    // Random traffic with a reset now and then
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if ($urandom_range(ResetPause - 1) == 0) begin
        #2 rst_ni = 1'b0;
        resets++;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_ni = 1'b1;
      end
    end

    for (int i = 0; i < 13; i++) begin
      $display("cover %0d: %0d", i, cover_count[i]);
      if (cover_count[i] == 0) begin
        $display("cover point %0d never hit", i);
        errors++;
      end
    end
    if (errors != 0) begin
      $fatal(1, "kvr_bps_csr_fv_tb: %0d errors", errors);
    end
    $display("kvr_bps_csr_fv_tb: pass, %0d cycles, %0d resets", Cycles, resets);
    $finish;
  end

endmodule
