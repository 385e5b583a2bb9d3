// -----------------------------------------------------------------------------
// kvr_bps_gate_xcheck.sv : known Kinvara-BPS control outputs after reset
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module kvr_bps_gate_xcheck;

  localparam int unsigned HalfPeriod  = 5;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned CheckCycles = 400;
  localparam int unsigned ReadStart   = 20;
  localparam int unsigned ReadLimit   = 50;

  // STATUS register of the Kinvara-BPS Interface Specification
  localparam logic [7:0] RegStatus = 8'h18;

  // ===========================================================================
  // Clock, reset and ports
  // ===========================================================================

  logic        clk;
  logic        rst_ni;

  logic [ 7:0] s_axil_awaddr;
  logic        s_axil_awvalid;
  wire         s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_wvalid;
  wire         s_axil_wready;
  wire  [ 1:0] s_axil_bresp;
  wire         s_axil_bvalid;
  logic        s_axil_bready;
  logic [ 7:0] s_axil_araddr;
  logic        s_axil_arvalid;
  wire         s_axil_arready;
  wire  [31:0] s_axil_rdata;
  wire  [ 1:0] s_axil_rresp;
  wire         s_axil_rvalid;
  logic        s_axil_rready;

  logic [63:0] s_axis_tdata;
  logic        s_axis_tuser;
  logic        s_axis_tvalid;
  wire         s_axis_tready;
  logic        s_axis_tlast;

  wire  [63:0] m_axis_tdata;
  wire  [39:0] m_axis_tuser;
  wire         m_axis_tvalid;
  logic        m_axis_tready;
  wire         m_axis_tlast;

  wire         irq;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // ===========================================================================
  // Netlist
  // ===========================================================================

  kvr_bps_top u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (s_axis_tlast),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .irq_o         (irq)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Payloads, the start mark included, stay unknown while their valid is low,
  // so any control path that reads them unqualified shows up as an unknown
  // output.
  int unsigned cycle;
  int unsigned errors;
  logic        released;
  logic        read_done;

  initial begin
    rst_ni         = 1'b1;
    released       = 1'b0;
    read_done      = 1'b0;
    s_axil_awaddr  = 'x;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = 'x;
    s_axil_wstrb   = 'x;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_araddr  = 'x;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    s_axis_tdata   = 'x;
    s_axis_tuser   = 1'bx;
    s_axis_tvalid  = 1'b0;
    s_axis_tlast   = 1'bx;
    m_axis_tready  = 1'b1;

    // Reset falls at 1 ns rather than starting low, because the asynchronous
    // reset fires only on an edge
    #1 rst_ni = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_ni   = 1'b1;
    released = 1'b1;

    // One read of STATUS. Inputs change at the falling edge and outputs are
    // sampled one nanosecond later, once they have settled.
    repeat (ReadStart) @(negedge clk);
    s_axil_araddr  = RegStatus;
    s_axil_arvalid = 1'b1;
    #1;
    for (int unsigned wait_cycles = 0; s_axil_arready !== 1'b1; wait_cycles++) begin
      if (wait_cycles == ReadLimit) fail_now("read address never accepted");
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 'x;
    #1;
    for (int unsigned wait_cycles = 0; s_axil_rvalid !== 1'b1; wait_cycles++) begin
      if (wait_cycles == ReadLimit) fail_now("read data never returned");
      @(negedge clk);
      #1;
    end
    if (s_axil_rdata !== 32'h0) fail_now($sformatf("STATUS read %h after reset", s_axil_rdata));
    read_done = 1'b1;
  end

  task automatic fail_now(input string message);
    $display("xcheck: FAIL %s", message);
    $fatal(1);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  localparam int unsigned Outputs = 14;

  int unsigned unknown[Outputs];
  string       names[Outputs];

  task automatic check(input int unsigned index, input string name, input logic [63:0] value,
                       input logic sampled);
    names[index] = name;
    if (sampled && $isunknown(value)) begin
      if (unknown[index] == 0) $display("xcheck: %s unknown from cycle %0d", name, cycle);
      unknown[index]++;
      errors++;
    end
  endtask

  always @(negedge clk) begin
    #1;
    if (released) begin
      cycle++;
      check(0, "s_axil_awready", s_axil_awready, 1'b1);
      check(1, "s_axil_wready", s_axil_wready, 1'b1);
      check(2, "s_axil_bvalid", s_axil_bvalid, 1'b1);
      check(3, "s_axil_arready", s_axil_arready, 1'b1);
      check(4, "s_axil_rvalid", s_axil_rvalid, 1'b1);
      check(5, "s_axis_tready", s_axis_tready, 1'b1);
      check(6, "m_axis_tvalid", m_axis_tvalid, 1'b1);
      check(7, "m_axis_tlast", m_axis_tlast, 1'b1);
      check(8, "irq_o", irq, 1'b1);
      check(9, "s_axil_bresp", s_axil_bresp, s_axil_bvalid === 1'b1);
      check(10, "s_axil_rresp", s_axil_rresp, s_axil_rvalid === 1'b1);
      check(11, "s_axil_rdata", s_axil_rdata, s_axil_rvalid === 1'b1);
      check(12, "m_axis_tdata", m_axis_tdata, m_axis_tvalid === 1'b1);
      check(13, "m_axis_tuser", m_axis_tuser, m_axis_tvalid === 1'b1);

      if (cycle == CheckCycles) begin
        for (int index = 0; index < Outputs; index++) begin
          if (unknown[index] != 0) begin
            $display("xcheck: %s unknown in %0d of %0d cycles", names[index], unknown[index],
                     cycle);
          end
        end
        if (!read_done) fail_now("STATUS read did not complete");
        if (errors != 0) fail_now($sformatf("%0d unknown output samples", errors));
        $display("xcheck: passed, %0d cycles after reset without unknown outputs", cycle);
        $finish;
      end
    end
  end

endmodule
