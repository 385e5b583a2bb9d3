// -----------------------------------------------------------------------------
// kvr_top.sv : Kinvara-LDPC decoder top level
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"

module kvr_top
  import kvr_pkg::*;
#(
    parameter kvr_cfg_t Cfg = KvrDefaultCfg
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

    // Channel LLR stream
    input  logic [ StreamWidth-1:0] s_axis_tdata,
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic                    s_axis_tlast,

    // Decision and status stream
    output logic [ StreamWidth-1:0] m_axis_tdata,
    output logic [StreamWidth/8-1:0] m_axis_tkeep,
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready,
    output logic                    m_axis_tlast,

    output logic                    irq_o
);

  `KVR_TYPEDEF_ALL(Cfg)

  localparam int unsigned ColWidth = col_w(Cfg);
  localparam int unsigned AppBits  = Cfg.ZMax * Cfg.AppWidth;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  kvr_axil_req_t      axil_req;
  kvr_axil_rsp_t      axil_rsp;

  kvr_edge_host_req_t edge_host_req;
  kvr_edge_host_rsp_t edge_host_rsp;
  kvr_wt_host_req_t   wt_host_req;
  kvr_wt_host_rsp_t   wt_host_rsp;

  logic               job_valid;
  kvr_frame_t         job;
  logic               job_ready;
  logic               frame_valid;
  kvr_frame_t         frame;
  logic               frame_ready;
  logic               slot_free;
  logic [SlotWidth-1:0] slot_free_id;

  kvr_slot_rd_t       copy_rd;
  kvr_llr_col_t       copy_data;
  kvr_copy_wr_t       copy_wr;
  kvr_slot_rd_t       chan_rd;
  kvr_llr_col_t       chan_data;

  kvr_rd_edge_t       rd_edge;
  logic [shift_w(Cfg)-1:0] delta_r1;
  logic [z_w(Cfg)-1:0]     z_r1;
  kvr_wr_step_t       wr_step;
  kvr_wb_t            wb;
  kvr_cnu_rpt_t       cnu_rpt;
  kvr_wt_start_t      wt_start;
  logic               wt_rdy;
  kvr_wt_t            rd_wt;
  kvr_wt_t            wr_wt;

  kvr_app_col_t       app_rdata;
  kvr_app_col_t       app_wdata;
  kvr_app_col_t       app_copy_data;
  logic               app_we;
  logic [ColWidth-1:0] app_waddr;
  kvr_rot_req_t       rot_req;
  kvr_app_col_t       rot_data;

  logic               fin_valid;
  kvr_fin_job_t       fin_job;
  logic               fin_ready;
  kvr_retire_t        retire;

  logic               ingest_busy;
  logic               sched_busy;
  logic               egress_busy;

  // ===========================================================================
  // AXI4-Lite packing
  // ===========================================================================

  assign axil_req.awaddr  = s_axil_awaddr;
  assign axil_req.awvalid = s_axil_awvalid;
  assign axil_req.wdata   = s_axil_wdata;
  assign axil_req.wstrb   = s_axil_wstrb;
  assign axil_req.wvalid  = s_axil_wvalid;
  assign axil_req.bready  = s_axil_bready;
  assign axil_req.araddr  = s_axil_araddr;
  assign axil_req.arvalid = s_axil_arvalid;
  assign axil_req.rready  = s_axil_rready;

  assign s_axil_awready   = axil_rsp.awready;
  assign s_axil_wready    = axil_rsp.wready;
  assign s_axil_bresp     = axil_rsp.bresp;
  assign s_axil_bvalid    = axil_rsp.bvalid;
  assign s_axil_arready   = axil_rsp.arready;
  assign s_axil_rdata     = axil_rsp.rdata;
  assign s_axil_rresp     = axil_rsp.rresp;
  assign s_axil_rvalid    = axil_rsp.rvalid;

  // ===========================================================================
  // Registers, queue and interrupt
  // ===========================================================================

  kvr_csr #(
      .Cfg            (Cfg),
      .axil_req_t     (kvr_axil_req_t),
      .axil_rsp_t     (kvr_axil_rsp_t),
      .edge_host_req_t(kvr_edge_host_req_t),
      .edge_host_rsp_t(kvr_edge_host_rsp_t),
      .wt_host_req_t  (kvr_wt_host_req_t),
      .wt_host_rsp_t  (kvr_wt_host_rsp_t),
      .frame_t        (kvr_frame_t),
      .retire_t       (kvr_retire_t)
  ) u_csr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .axil_req_i (axil_req),
      .axil_rsp_o (axil_rsp),
      .edge_req_o (edge_host_req),
      .edge_rsp_i (edge_host_rsp),
      .wt_req_o   (wt_host_req),
      .wt_rsp_i   (wt_host_rsp),
      .job_valid_o(job_valid),
      .job_o      (job),
      .job_ready_i(job_ready),
      .retire_i   (retire),
      .busy_i     ({egress_busy, sched_busy, ingest_busy}),
      .irq_o      (irq_o)
  );

  // ===========================================================================
  // Input stream and channel slots
  // ===========================================================================

  kvr_ingest #(
      .Cfg      (Cfg),
      .frame_t  (kvr_frame_t),
      .slot_rd_t(kvr_slot_rd_t),
      .llr_col_t(kvr_llr_col_t)
  ) u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tlast_i (s_axis_tlast),
      .job_valid_i    (job_valid),
      .job_i          (job),
      .job_ready_o    (job_ready),
      .frame_valid_o  (frame_valid),
      .frame_o        (frame),
      .frame_ready_i  (frame_ready),
      .slot_free_i    (slot_free),
      .slot_free_id_i (slot_free_id),
      .copy_rd_i      (copy_rd),
      .copy_data_o    (copy_data),
      .chan_rd_i      (chan_rd),
      .chan_data_o    (chan_data),
      .busy_o         (ingest_busy)
  );

  // ===========================================================================
  // Layer sequencer
  // ===========================================================================

  kvr_sched #(
      .Cfg            (Cfg),
      .edge_t         (kvr_edge_t),
      .rd_edge_t      (kvr_rd_edge_t),
      .wr_step_t      (kvr_wr_step_t),
      .wb_t           (kvr_wb_t),
      .cnu_rpt_t      (kvr_cnu_rpt_t),
      .wt_start_t     (kvr_wt_start_t),
      .edge_host_req_t(kvr_edge_host_req_t),
      .edge_host_rsp_t(kvr_edge_host_rsp_t),
      .frame_t        (kvr_frame_t),
      .slot_rd_t      (kvr_slot_rd_t),
      .copy_wr_t      (kvr_copy_wr_t),
      .fin_job_t      (kvr_fin_job_t)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .edge_req_i    (edge_host_req),
      .edge_rsp_o    (edge_host_rsp),
      .frame_valid_i (frame_valid),
      .frame_i       (frame),
      .frame_ready_o (frame_ready),
      .slot_free_o   (slot_free),
      .slot_free_id_o(slot_free_id),
      .copy_rd_o     (copy_rd),
      .copy_wr_o     (copy_wr),
      .rd_edge_o     (rd_edge),
      .wr_step_o     (wr_step),
      .wb_i          (wb),
      .rpt_i         (cnu_rpt),
      .wt_start_o    (wt_start),
      .wt_rdy_i      (wt_rdy),
      .fin_valid_o   (fin_valid),
      .fin_job_o     (fin_job),
      .fin_ready_i   (fin_ready),
      .busy_o        (sched_busy)
  );

  // ===========================================================================
  // Weight memory
  // ===========================================================================

  kvr_wram #(
      .Cfg          (Cfg),
      .rd_edge_t    (kvr_rd_edge_t),
      .wr_step_t    (kvr_wr_step_t),
      .wt_t         (kvr_wt_t),
      .wt_start_t   (kvr_wt_start_t),
      .wt_host_req_t(kvr_wt_host_req_t),
      .wt_host_rsp_t(kvr_wt_host_rsp_t)
  ) u_wram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wt_start_i(wt_start),
      .wt_rdy_o  (wt_rdy),
      .rd_edge_i (rd_edge),
      .rd_wt_o   (rd_wt),
      .wr_step_i (wr_step),
      .wr_wt_o   (wr_wt),
      .host_req_i(wt_host_req),
      .host_rsp_o(wt_host_rsp)
  );

  // ===========================================================================
  // APP memory
  // ===========================================================================

  // Sign extension of the copied channel column
  always_comb begin
    for (int lane = 0; lane < Cfg.ZMax; lane++) begin
      app_copy_data[lane] = Cfg.AppWidth'(signed'(copy_data[lane]));
    end
  end

  // Write-back or copy, never both, so an and-or select is exact
  assign app_we    = wb.valid | copy_wr.valid;
  assign app_waddr = wb.valid ? wb.col : copy_wr.col;
  assign app_wdata = (wb.data & {AppBits{wb.valid}}) | (app_copy_data & {AppBits{copy_wr.valid}});

  kvr_ram_1r1w #(
      .Depth(Cfg.MaxCols),
      .Width(AppBits)
  ) u_app_ram (
      .clk_i  (clk_i),
      .re_i   (rd_edge.valid),
      .raddr_i(rd_edge.col),
      .rdata_o(app_rdata),
      .we_i   (app_we),
      .waddr_i(app_waddr),
      .wdata_i(app_wdata)
  );

  // Rotation of R1 read data
  always_ff @(posedge clk_i) begin
    delta_r1 <= rd_edge.delta;
    z_r1     <= rd_edge.z;
  end

  assign rot_req.data  = app_rdata;
  assign rot_req.delta = delta_r1;
  assign rot_req.z     = z_r1;

  kvr_rot #(
      .Cfg      (Cfg),
      .rot_req_t(kvr_rot_req_t),
      .app_col_t(kvr_app_col_t)
  ) u_rot (
      .clk_i (clk_i),
      .req_i (rot_req),
      .data_o(rot_data)
  );

  // ===========================================================================
  // Check-node unit
  // ===========================================================================

  kvr_cnu #(
      .Cfg      (Cfg),
      .rd_edge_t(kvr_rd_edge_t),
      .wr_step_t(kvr_wr_step_t),
      .wb_t     (kvr_wb_t),
      .cnu_rpt_t(kvr_cnu_rpt_t),
      .app_col_t(kvr_app_col_t),
      .wt_t     (kvr_wt_t)
  ) u_cnu (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_edge_i(rd_edge),
      .rd_wt_i  (rd_wt),
      .app_i    (rot_data),
      .wr_step_i(wr_step),
      .wr_wt_i  (wr_wt),
      .wb_o     (wb),
      .rpt_o    (cnu_rpt)
  );

  // ===========================================================================
  // Output stream
  // ===========================================================================

  kvr_egress #(
      .Cfg       (Cfg),
      .rd_edge_t (kvr_rd_edge_t),
      .app_col_t (kvr_app_col_t),
      .llr_col_t (kvr_llr_col_t),
      .slot_rd_t (kvr_slot_rd_t),
      .fin_job_t (kvr_fin_job_t),
      .retire_t  (kvr_retire_t)
  ) u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fin_valid_i    (fin_valid),
      .fin_job_i      (fin_job),
      .fin_ready_o    (fin_ready),
      .rd_edge_i      (rd_edge),
      .rot_data_i     (rot_data),
      .chan_rd_o      (chan_rd),
      .chan_data_i    (chan_data),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tkeep_o (m_axis_tkeep),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tlast_o (m_axis_tlast),
      .retire_o       (retire),
      .busy_o         (egress_busy)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_app_write_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wb.valid && copy_wr.valid))
  else $error("write-back and copy collide on the APP write port");
`endif

endmodule
