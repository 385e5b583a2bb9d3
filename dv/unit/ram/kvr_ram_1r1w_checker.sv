// -----------------------------------------------------------------------------
// kvr_ram_1r1w_checker.sv : random traffic check of kvr_ram_1r1w
// -----------------------------------------------------------------------------

module kvr_ram_1r1w_checker #(
    parameter string       Name   = "1r1w",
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

  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] rdata;
  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;
  logic [AddrWidth-1:0] last_write_addr;

  // Reference array
  logic [    Width-1:0] model           [Depth];
  bit                   written         [Depth];
  logic                 check_q;
  logic [    Width-1:0] expected_q;
  logic [AddrWidth-1:0] check_addr_q;

  kvr_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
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
    re              = 1'b0;
    we              = 1'b0;
    raddr           = '0;
    waddr           = '0;
    wdata           = '0;
    last_write_addr = '0;

    // Fill in order with random reads, then mix at random
    for (int unsigned cycle = 0; cycle < Depth + Cycles; cycle++) begin
      @(negedge clk_i);
      if (cycle < Depth) begin
        we    = 1'b1;
        waddr = AddrWidth'(cycle);
      end else begin
        we    = ($urandom_range(99, 0) < 50);
        waddr = random_addr();
      end
      wdata = random_word();
      re    = ($urandom_range(99, 0) < 70);
      case ($urandom_range(
          3, 0
      ))
        0:       raddr = waddr;
        1:       raddr = last_write_addr;
        default: raddr = random_addr();
      endcase
      if (we) begin
        last_write_addr = waddr;
      end
    end

    @(negedge clk_i);
    re = 1'b0;
    we = 1'b0;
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

    // Same-address read and write leaves the read data undefined
    check_q      <= re && written[raddr] && !(we && waddr == raddr);
    expected_q   <= model[raddr];
    check_addr_q <= raddr;
    if (we) begin
      model[waddr]   <= wdata;
      written[waddr] <= 1'b1;
    end
  end

endmodule
