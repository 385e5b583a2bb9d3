// -----------------------------------------------------------------------------
// kvr_bps_top.sv : Kinvara-BPS carrier recovery top level
// -----------------------------------------------------------------------------

`include "kvr_bps_typedef.svh"

module kvr_bps_top
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg = KvrBpsDefaultCfg
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,

    // AXI4-Lite slave
    input  logic [  AxiAddrWidth-1:0] s_axil_awaddr,
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [  AxiDataWidth-1:0] s_axil_wdata,
    input  logic [AxiDataWidth/8-1:0] s_axil_wstrb,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    output logic [               1:0] s_axil_bresp,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    input  logic [  AxiAddrWidth-1:0] s_axil_araddr,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    output logic [  AxiDataWidth-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,

    // Equalized symbol stream
    input  logic [   StreamWidth-1:0] s_axis_tdata,
    input  logic [   InUserWidth-1:0] s_axis_tuser,
    input  logic                      s_axis_tvalid,
    output logic                      s_axis_tready,
    input  logic                      s_axis_tlast,

    // Derotated symbol stream
    output logic [   StreamWidth-1:0] m_axis_tdata,
    output logic [  OutUserWidth-1:0] m_axis_tuser,
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,
    output logic                      m_axis_tlast,

    output logic                      irq_o
);

  `KVR_BPS_TYPEDEF_ALL(Cfg)

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  kvr_bps_axil_req_t axil_req;
  kvr_bps_axil_rsp_t axil_rsp;
  kvr_bps_regs_t     regs;
  kvr_bps_in_stat_t  in_stat;
  kvr_bps_check_t    check;
  kvr_bps_slot_t     slot;
  kvr_bps_dist_t     dist_beat;
  kvr_bps_est_t      est;
  kvr_bps_phase_t    phase;
  kvr_bps_beat_t     beat;
  logic              beat_valid;
  logic              credit;

  assign axil_req = '{
          awaddr:  s_axil_awaddr,
          awvalid: s_axil_awvalid,
          wdata:   s_axil_wdata,
          wstrb:   s_axil_wstrb,
          wvalid:  s_axil_wvalid,
          bready:  s_axil_bready,
          araddr:  s_axil_araddr,
          arvalid: s_axil_arvalid,
          rready:  s_axil_rready
      };

  assign s_axil_awready = axil_rsp.awready;
  assign s_axil_wready  = axil_rsp.wready;
  assign s_axil_bresp   = axil_rsp.bresp;
  assign s_axil_bvalid  = axil_rsp.bvalid;
  assign s_axil_arready = axil_rsp.arready;
  assign s_axil_rdata   = axil_rsp.rdata;
  assign s_axil_rresp   = axil_rsp.rresp;
  assign s_axil_rvalid  = axil_rsp.rvalid;

  // ===========================================================================
  // Registers, counters and events
  // ===========================================================================

  kvr_bps_csr #(
      .Cfg       (Cfg),
      .axil_req_t(kvr_bps_axil_req_t),
      .axil_rsp_t(kvr_bps_axil_rsp_t),
      .regs_t    (kvr_bps_regs_t),
      .in_stat_t (kvr_bps_in_stat_t),
      .check_t   (kvr_bps_check_t)
  ) u_csr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .axil_req_i(axil_req),
      .axil_rsp_o(axil_rsp),
      .regs_o    (regs),
      .in_stat_i (in_stat),
      .check_i   (check),
      .irq_o     (irq_o)
  );

  // ===========================================================================
  // Input stream and burst framing
  // ===========================================================================

  kvr_bps_ingest #(
      .Cfg      (Cfg),
      .regs_t   (kvr_bps_regs_t),
      .in_stat_t(kvr_bps_in_stat_t),
      .slot_t   (kvr_bps_slot_t)
  ) u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tlast_i (s_axis_tlast),
      .regs_i         (regs),
      .stat_o         (in_stat),
      .slot_o         (slot),
      .credit_i       (credit)
  );

  // ===========================================================================
  // Phase search
  // ===========================================================================

  kvr_bps_metric #(
      .Cfg   (Cfg),
      .slot_t(kvr_bps_slot_t),
      .dist_t(kvr_bps_dist_t)
  ) u_metric (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .slot_i(slot),
      .dist_o(dist_beat)
  );

  kvr_bps_window #(
      .Cfg   (Cfg),
      .dist_t(kvr_bps_dist_t),
      .est_t (kvr_bps_est_t)
  ) u_window (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .dist_i(dist_beat),
      .est_o (est)
  );

  kvr_bps_track #(
      .Cfg    (Cfg),
      .est_t  (kvr_bps_est_t),
      .phase_t(kvr_bps_phase_t)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .est_i  (est),
      .phase_o(phase)
  );

  // ===========================================================================
  // Derotation and output
  // ===========================================================================

  kvr_bps_derot #(
      .Cfg    (Cfg),
      .slot_t (kvr_bps_slot_t),
      .phase_t(kvr_bps_phase_t),
      .beat_t (kvr_bps_beat_t),
      .check_t(kvr_bps_check_t)
  ) u_derot (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (slot),
      .phase_i     (phase),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .check_o     (check)
  );

  kvr_bps_egress #(
      .Cfg   (Cfg),
      .beat_t(kvr_bps_beat_t)
  ) u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid),
      .beat_i         (beat),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tuser_o (m_axis_tuser),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tlast_o (m_axis_tlast),
      .credit_o       (credit)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.PhasesPerCycle < Cfg.TestPhases && slot_cycles(Cfg) >= 2)
    else $fatal(1, "PhasesPerCycle must be at most TestPhases / 2");
    assert (Cfg.TestPhases inside {16, 32, 64})
    else $fatal(1, "TestPhases must be 16, 32 or 64");
    assert (Cfg.PhasesPerCycle inside {4, 8, 16})
    else $fatal(1, "PhasesPerCycle must be 4, 8 or 16");
    assert (Cfg.SampleWidth inside {[8 : 10]} && Cfg.DistWidth inside {[5 : 7]})
    else $fatal(1, "SampleWidth must be 8 to 10 and DistWidth 5 to 7");
    assert (Cfg.MaxHalfWindow inside {3, 7, 15, 31})
    else $fatal(1, "MaxHalfWindow must be 3, 7, 15 or 31");
  end

  a_no_tready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_axis_tready && !m_axis_tvalid);
`endif

endmodule
