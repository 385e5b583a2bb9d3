// -----------------------------------------------------------------------------
// kvr_bps_tb_checks.sv : port protocol checks of kvr_bps_top
// -----------------------------------------------------------------------------

module kvr_bps_tb_checks #(
    parameter int unsigned SlotCycles = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic         s_axil_bvalid,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic         s_axil_rvalid,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         s_axil_bready,
    input logic         s_axil_rready,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic         s_axis_tuser,
    input logic         s_axis_tlast,
    input logic [ 63:0] m_axis_tdata,
    input logic [ 39:0] m_axis_tuser,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic         m_axis_tlast,
    input logic         irq_o
);

  // ===========================================================================
  // Edges since reset release
  // ===========================================================================

  // Edge 1 is the first rising edge of clk_i that samples rst_ni high
  int unsigned edges;
  bit aw_from_release;
  bit w_from_release;
  bit ar_from_release;
  bit in_from_release;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges <= 0;
    end else if (edges < 3) begin
      edges <= edges + 1;
    end
  end

  // Valids high in the cycle before edge 1 count as presented from release
  always @(posedge clk_i) begin
    if (rst_ni && edges == 0) begin
      aw_from_release <= s_axil_awvalid;
      w_from_release  <= s_axil_wvalid;
      ar_from_release <= s_axil_arvalid;
      in_from_release <= s_axis_tvalid;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && edges == 0) begin
      kvr_tb_pkg::check(!(s_axil_awready || s_axil_wready || s_axil_arready || s_axis_tready),
                        "a ready is high at edge 1 after reset");
    end
    if (rst_ni && edges == 1) begin
      if (aw_from_release) begin
        kvr_tb_pkg::check(s_axil_awready, "awready low at edge 2 with awvalid from release");
      end
      if (w_from_release) begin
        kvr_tb_pkg::check(s_axil_wready, "wready low at edge 2 with wvalid from release");
      end
      if (ar_from_release && !aw_from_release) begin
        kvr_tb_pkg::check(s_axil_arready, "arready low at edge 2 with arvalid from release");
      end
      if (in_from_release) begin
        kvr_tb_pkg::check(s_axis_tready, "s_axis_tready low at edge 2 with a beat from release");
      end
    end
  end

  // ===========================================================================
  // Outputs in reset
  // ===========================================================================

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      kvr_tb_pkg::check(!(s_axis_tready || m_axis_tvalid || m_axis_tlast || irq_o
                          || s_axil_awready || s_axil_wready || s_axil_arready
                          || s_axil_bvalid || s_axil_rvalid),
                        "ready, valid, m_axis_tlast or irq_o high in reset");
    end
  end

  // ===========================================================================
  // Input rate
  // ===========================================================================

  longint unsigned last_accept;
  bit              accepted_once;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_once <= 1'b0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      if (accepted_once) begin
        kvr_tb_pkg::check(kvr_tb_pkg::cycle - last_accept >= 64'(SlotCycles), $sformatf(
                          "input beats accepted %0d cycles apart, fewer than C = %0d",
                          kvr_tb_pkg::cycle - last_accept,
                          SlotCycles
                          ));
      end
      accepted_once <= 1'b1;
      last_accept   <= kvr_tb_pkg::cycle;
    end
  end

  // ===========================================================================
  // Output stream and AXI4-Lite responses hold until accepted
  // ===========================================================================

  logic         out_waiting;
  logic [104:0] out_held;
  logic         b_waiting;
  logic [  1:0] b_held;
  logic         r_waiting;
  logic [ 33:0] r_held;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_waiting <= 1'b0;
      b_waiting   <= 1'b0;
      r_waiting   <= 1'b0;
    end else begin
      if (out_waiting) begin
        kvr_tb_pkg::check(m_axis_tvalid && {m_axis_tlast, m_axis_tuser, m_axis_tdata} == out_held,
                          "output beat dropped or changed before it was accepted");
      end
      if (b_waiting) begin
        kvr_tb_pkg::check(s_axil_bvalid && s_axil_bresp == b_held,
                          "write response dropped or changed before it was accepted");
      end
      if (r_waiting) begin
        kvr_tb_pkg::check(s_axil_rvalid && {s_axil_rresp, s_axil_rdata} == r_held,
                          "read response dropped or changed before it was accepted");
      end
      out_waiting <= m_axis_tvalid && !m_axis_tready;
      out_held    <= {m_axis_tlast, m_axis_tuser, m_axis_tdata};
      b_waiting   <= s_axil_bvalid && !s_axil_bready;
      b_held      <= s_axil_bresp;
      r_waiting   <= s_axil_rvalid && !s_axil_rready;
      r_held      <= {s_axil_rresp, s_axil_rdata};
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  typedef enum logic [4:0] {
    CoverInBackToBack,
    CoverInStalled,
    CoverInBothMarks,
    CoverOutStalled,
    CoverOutBackToBack,
    CoverOutStart,
    CoverOutPilot,
    CoverOutSlipX,
    CoverOutSlipY,
    CoverOutSlipBoth,
    CoverOutJumpX,
    CoverOutJumpY,
    CoverOutLast,
    CoverReadError,
    CoverWriteError,
    CoverWriteWithRead,
    CoverIrqRise,
    CoverResetOutValid,
    CoverInFromRelease,
    CoverAwFromRelease,
    CoverArFromRelease,
    CoverCount
  } cover_t;

  localparam string CoverNames[CoverCount] = '{
      "in_back_to_back",
      "in_stalled",
      "in_both_marks",
      "out_stalled",
      "out_back_to_back",
      "out_start",
      "out_pilot",
      "out_slip_x",
      "out_slip_y",
      "out_slip_both",
      "out_jump_x",
      "out_jump_y",
      "out_last",
      "read_error",
      "write_error",
      "write_with_read",
      "irq_rise",
      "reset_out_valid",
      "in_from_release",
      "aw_from_release",
      "ar_from_release"
  };

  longint unsigned cover_hits[CoverCount];
  logic            out_taken_q;
  logic            irq_q;
  logic            out_valid_q;

  function automatic void hit(cover_t point, bit condition);
    if (condition) cover_hits[point]++;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      hit(CoverInBackToBack, s_axis_tvalid && s_axis_tready && accepted_once
          && kvr_tb_pkg::cycle - last_accept == 64'(SlotCycles));
      hit(CoverInStalled, s_axis_tvalid && !s_axis_tready && edges > 1);
      hit(CoverInBothMarks, s_axis_tvalid && s_axis_tready && s_axis_tuser && s_axis_tlast);
      hit(CoverOutStalled, m_axis_tvalid && !m_axis_tready);
      hit(CoverOutBackToBack, m_axis_tvalid && m_axis_tready && out_taken_q);
      if (m_axis_tvalid && m_axis_tready) begin
        hit(CoverOutStart, m_axis_tuser[0]);
        hit(CoverOutPilot, m_axis_tuser[1]);
        hit(CoverOutJumpX, m_axis_tuser[2]);
        hit(CoverOutJumpY, m_axis_tuser[3]);
        hit(CoverOutSlipX, m_axis_tuser[4]);
        hit(CoverOutSlipY, m_axis_tuser[5]);
        hit(CoverOutSlipBoth, m_axis_tuser[4] && m_axis_tuser[5]);
        hit(CoverOutLast, m_axis_tlast);
      end
      hit(CoverReadError, s_axil_rvalid && s_axil_rready && s_axil_rresp == 2'b10);
      hit(CoverWriteError, s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b10);
      hit(CoverWriteWithRead, s_axil_awvalid && s_axil_awready && s_axil_arvalid);
      hit(CoverIrqRise, irq_o && !irq_q);
      hit(CoverInFromRelease, edges == 1 && in_from_release && s_axis_tready);
      hit(CoverAwFromRelease, edges == 1 && aw_from_release && s_axil_awready);
      hit(CoverArFromRelease, edges == 1 && ar_from_release && s_axil_arready);
    end
    out_taken_q <= rst_ni && m_axis_tvalid && m_axis_tready;
    irq_q       <= irq_o;
    out_valid_q <= rst_ni && m_axis_tvalid;
  end

  always @(negedge rst_ni) hit(CoverResetOutValid, out_valid_q);

  function automatic void report();
    for (int i = 0; i < CoverCount; i++) $display("cover %s %0d", CoverNames[i], cover_hits[i]);
  endfunction

endmodule
