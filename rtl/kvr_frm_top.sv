// -----------------------------------------------------------------------------
// kvr_frm_top.sv : Kinvara-FRM transport framer top level
// -----------------------------------------------------------------------------

`include "kvr_frm_typedef.svh"

module kvr_frm_top
  import kvr_frm_pkg::*;
#(
    parameter kvr_frm_cfg_t Cfg = KvrFrmDefaultCfg,
    localparam int unsigned BeatWidth = Cfg.NumLanes * WordWidth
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

    // Client stream in
    input  logic [     BeatWidth-1:0] s_axis_tdata,
    input  logic                      s_axis_tvalid,
    output logic                      s_axis_tready,

    // Line out, all lanes together
    output logic [     BeatWidth-1:0] line_tx_data_o,
    output logic [     KindWidth-1:0] line_tx_kind_o,
    output logic [     ModeWidth-1:0] line_tx_mode_o,
    output logic                      line_tx_valid_o,
    input  logic                      line_tx_ready_i,

    // Line in, one valid per lane
    input  logic [     BeatWidth-1:0] line_rx_data_i,
    input  logic [  Cfg.NumLanes-1:0] line_rx_valid_i,

    // Client stream out
    output logic [     BeatWidth-1:0] m_axis_tdata,
    output logic [  OutUserWidth-1:0] m_axis_tuser,
    output logic                      m_axis_tlast,
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,

    output logic                      irq_o
);

  `KVR_FRM_TYPEDEF_ALL(Cfg)

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  kvr_frm_axil_req_t     axil_req;
  kvr_frm_axil_rsp_t     axil_rsp;
  kvr_frm_ctrl_t         ctrl;
  kvr_frm_table_t        mode_table;
  kvr_frm_switch_cmd_t   switch_cmd;
  kvr_frm_tx_fields_t    tx_fields;
  kvr_frm_tx_event_t     tx_event;
  kvr_frm_line_row_t     line_row;
  kvr_frm_switch_state_t switch_state;
  kvr_frm_switch_event_t switch_event;
  kvr_frm_schedule_t     schedule;
  kvr_frm_rx_frame_t     rx_frame;
  kvr_frm_rx_mode_t      rx_mode;
  kvr_frm_rx_event_t     rx_event;
  kvr_frm_lane_word_t    [Cfg.NumLanes-1:0] lane_word;
  kvr_frm_lane_lock_t    [Cfg.NumLanes-1:0] lane_lock;
  kvr_frm_lane_status_t  [Cfg.NumLanes-1:0] lane_status;
  logic                  [Cfg.NumLanes-1:0] lock_loss;
  kvr_frm_row_t          row;
  kvr_frm_deskew_state_t deskew_state;
  kvr_frm_out_row_t      out_row;
  logic                  drop_row;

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
  // Registers
  // ===========================================================================

  kvr_frm_csr #(
      .Cfg           (Cfg),
      .axil_req_t    (kvr_frm_axil_req_t),
      .axil_rsp_t    (kvr_frm_axil_rsp_t),
      .deskew_state_t(kvr_frm_deskew_state_t),
      .rx_event_t    (kvr_frm_rx_event_t)
  ) u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axil_req_i    (axil_req),
      .axil_rsp_o    (axil_rsp),
      .ctrl_o        (ctrl),
      .table_o       (mode_table),
      .switch_cmd_o  (switch_cmd),
      .switch_state_i(switch_state),
      .switch_event_i(switch_event),
      .tx_event_i    (tx_event),
      .lane_status_i (lane_status),
      .lock_loss_i   (lock_loss),
      .deskew_state_i(deskew_state),
      .rx_mode_i     (rx_mode),
      .rx_event_i    (rx_event),
      .drop_row_i    (drop_row),
      .irq_o         (irq_o)
  );

  // ===========================================================================
  // Transmit direction
  // ===========================================================================

  kvr_frm_tx #(
      .Cfg       (Cfg),
      .beat_t    (kvr_frm_beat_t),
      .line_row_t(kvr_frm_line_row_t)
  ) u_tx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (ctrl),
      .table_i      (mode_table),
      .fields_i     (tx_fields),
      .event_o      (tx_event),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .line_row_o   (line_row),
      .line_valid_o (line_tx_valid_o),
      .line_ready_i (line_tx_ready_i)
  );

  assign line_tx_data_o = line_row.data;
  assign line_tx_kind_o = line_row.kind;
  assign line_tx_mode_o = line_row.mode;

  // ===========================================================================
  // Switching protocol
  // ===========================================================================

  kvr_frm_switch #(
      .Cfg(Cfg)
  ) u_switch (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ctrl_i    (ctrl),
      .table_i   (mode_table),
      .cmd_i     (switch_cmd),
      .tx_event_i(tx_event),
      .rx_frame_i(rx_frame),
      .fields_o  (tx_fields),
      .schedule_o(schedule),
      .state_o   (switch_state),
      .event_o   (switch_event)
  );

  // ===========================================================================
  // Receive lanes
  // ===========================================================================

  for (genvar lane = 0; lane < Cfg.NumLanes; lane++) begin : g_lane
    kvr_frm_lane #(
        .Cfg        (Cfg),
        .lane_word_t(kvr_frm_lane_word_t),
        .lane_lock_t(kvr_frm_lane_lock_t)
    ) u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_i   (ctrl.rx_enable),
        .valid_i    (line_rx_valid_i[lane]),
        .data_i     (line_rx_data_i[lane*WordWidth+:WordWidth]),
        .word_o     (lane_word[lane]),
        .lock_o     (lane_lock[lane]),
        .status_o   (lane_status[lane]),
        .lock_loss_o(lock_loss[lane])
    );
  end

  // ===========================================================================
  // Deskew, deframing and delivery
  // ===========================================================================

  kvr_frm_deskew #(
      .Cfg           (Cfg),
      .lane_word_t   (kvr_frm_lane_word_t),
      .lane_lock_t   (kvr_frm_lane_lock_t),
      .row_t         (kvr_frm_row_t),
      .deskew_state_t(kvr_frm_deskew_state_t)
  ) u_deskew (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(ctrl.rx_enable),
      .word_i  (lane_word),
      .lock_i  (lane_lock),
      .row_o   (row),
      .state_o (deskew_state)
  );

  kvr_frm_deframe #(
      .Cfg       (Cfg),
      .row_t     (kvr_frm_row_t),
      .out_row_t (kvr_frm_out_row_t),
      .rx_event_t(kvr_frm_rx_event_t)
  ) u_deframe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (ctrl.rx_enable),
      .all_rows_i(ctrl.all_rows),
      .table_i   (mode_table),
      .aligned_i (deskew_state.aligned),
      .row_i     (row),
      .schedule_i(schedule),
      .out_row_o (out_row),
      .frame_o   (rx_frame),
      .mode_o    (rx_mode),
      .event_o   (rx_event)
  );

  kvr_frm_egress #(
      .Cfg      (Cfg),
      .beat_t   (kvr_frm_beat_t),
      .out_row_t(kvr_frm_out_row_t)
  ) u_egress (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (ctrl.rx_enable),
      .row_i        (out_row),
      .drop_row_o   (drop_row),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready)
  );

endmodule
