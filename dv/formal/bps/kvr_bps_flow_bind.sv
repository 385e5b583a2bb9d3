// -----------------------------------------------------------------------------
// kvr_bps_flow_bind.sv : binds the symbol flow assertions into kvr_bps_top
// -----------------------------------------------------------------------------

bind kvr_bps_top kvr_bps_flow_checks #(
    .Cfg(Cfg)
) u_flow_checks (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .slot_valid   (slot.valid),
    .slot_last    (slot.slot.ctl.last),
    .store_read   (phase.valid),
    .store_data   (u_derot.store_data),
    .fifo_write   (beat_valid),
    .fifo_entry   (u_egress.wr_entry),
    .fifo_count   (8'(u_egress.count_q)),
    .credits      (8'(u_ingest.credits_q)),
    .credit       (credit),
    .hold         (u_ingest.hold_q),
    .out_regs     ({u_egress.head_valid_q, u_egress.skid_valid_q, u_egress.rd_valid_q})
);
