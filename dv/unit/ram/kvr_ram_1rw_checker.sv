// -----------------------------------------------------------------------------
// kvr_ram_1rw_checker.sv : random traffic check of kvr_ram_1rw
// -----------------------------------------------------------------------------

module kvr_ram_1rw_checker #(
    parameter string       Name   = "1rw",
    parameter int unsigned Depth  = 32,
    parameter int unsigned Width  = 8,
    parameter int unsigned Cycles = 2000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned checks_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;
  logic [AddrWidth-1:0] last_write_addr;

  // Reference array
  logic [    Width-1:0] model           [Depth];
  bit                   written         [Depth];
  logic                 check_q;
  logic [    Width-1:0] expected_q;
  logic [AddrWidth-1:0] check_addr_q;

  kvr_ram_1rw #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    word = '0;
    for (int unsigned chunk = 0; chunk < (Width + 31) / 32; chunk++) begin
      word = Width'({word, 32'($urandom)});
    end
    return word;
  endfunction

  function automatic logic [AddrWidth-1:0] random_addr();
    return AddrWidth'($urandom_range(Depth - 1, 0));
  endfunction

  initial begin
    done_o          = 1'b0;
    req             = 1'b0;
    we              = 1'b0;
    addr            = '0;
    wdata           = '0;
    last_write_addr = '0;

    // Fill in order, then mix at random with reads after writes
    for (int unsigned cycle = 0; cycle < Depth + Cycles; cycle++) begin
      @(negedge clk_i);
      wdata = random_word();
      if (cycle < Depth) begin
        req  = 1'b1;
        we   = 1'b1;
        addr = AddrWidth'(cycle);
      end else begin
        req  = ($urandom_range(99, 0) < 85);
        we   = ($urandom_range(99, 0) < 40);
        addr = ($urandom_range(3, 0) == 0) ? last_write_addr : random_addr();
      end
      if (req && we) begin
        last_write_addr = addr;
      end
    end

    @(negedge clk_i);
    req = 1'b0;
    we  = 1'b0;
    repeat (2) @(negedge clk_i);
    done_o = 1'b1;
  end

  // ===========================================================================
  // Check
  // ===========================================================================

  initial begin
    errors_o = 0;
    checks_o = 0;
    check_q  = 1'b0;
  end

  always @(posedge clk_i) begin
    if (check_q) begin
      checks_o <= checks_o + 1;
      if (rdata !== expected_q) begin
        errors_o <= errors_o + 1;
        if (errors_o < 5) begin
          $display("%s: read of %0d returned %h, expected %h", Name, check_addr_q, rdata,
                   expected_q);
        end
      end
    end

    check_q      <= req && !we && written[addr];
    expected_q   <= model[addr];
    check_addr_q <= addr;
    if (req && we) begin
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
    end
  end

endmodule
