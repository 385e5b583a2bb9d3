// -----------------------------------------------------------------------------
// kvr_bps_flow_skid_fv_core.sv : output register checks of kvr_bps_egress
// -----------------------------------------------------------------------------

`include "kvr_bps_typedef.svh"

module kvr_bps_flow_skid_fv_core
  import kvr_bps_pkg::*;
#(
    localparam kvr_bps_cfg_t Cfg = KvrBpsDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Free environment choices
    input logic         beat_valid_i,
    input logic [127:0] beat_i,
    input logic         tready_i,

    output logic       room_o,
    output logic       check_o,
    output logic       inv_o,
    output logic [1:0] cover_o
);

  `KVR_BPS_TYPEDEF_ALL(Cfg)

  localparam int unsigned Depth = out_depth(Cfg);

  // The free beat is wider than the beat of any legal build
  kvr_bps_beat_t beat;

  assign beat = beat_i[$bits(kvr_bps_beat_t)-1:0];

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  kvr_bps_egress #(
      .Cfg   (Cfg),
      .beat_t(kvr_bps_beat_t)
  ) u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat),
      .m_axis_tdata_o (),
      .m_axis_tuser_o (),
      .m_axis_tvalid_o(),
      .m_axis_tready_i(tready_i),
      .m_axis_tlast_o (),
      .credit_o       ()
  );

  // ===========================================================================
  // Input rule, check and covers
  // ===========================================================================

  // The ingest credits keep a beat out of a full FIFO
  assign room_o = u_egress.count_q < Depth;

  // Read data never meets a full skid register
  assign check_o = !(u_egress.rd_valid_q && u_egress.skid_valid_q);
  assign inv_o   = !u_egress.skid_valid_q || u_egress.head_valid_q;

  // Read data caught by the skid register, and a full skid register
  assign cover_o[0] = u_egress.rd_valid_q && !u_egress.head_free;
  assign cover_o[1] = u_egress.skid_valid_q && !u_egress.head_free;

endmodule
