// -----------------------------------------------------------------------------
// kvr_frm_lane_lint.sv : lint top of the lane with the block types
// -----------------------------------------------------------------------------

`include "kvr_frm_typedef.svh"

module kvr_frm_lane_lint
  import kvr_frm_pkg::*;
#(
    parameter kvr_frm_cfg_t Cfg = KvrFrmDefaultCfg
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   enable_i,
    input  logic                   valid_i,
    input  logic [  WordWidth-1:0] data_i,
    output logic [  WordWidth+1:0] word_o,
    output logic [LaneIdWidth+1:0] lock_o,
    output kvr_frm_lane_status_t   status_o,
    output logic                   lock_loss_o
);

  `KVR_FRM_TYPEDEF_ALL(Cfg)

  kvr_frm_lane_word_t lane_word;
  kvr_frm_lane_lock_t lane_lock;

  kvr_frm_lane #(
      .Cfg        (Cfg),
      .lane_word_t(kvr_frm_lane_word_t),
      .lane_lock_t(kvr_frm_lane_lock_t)
  ) u_lane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (enable_i),
      .valid_i    (valid_i),
      .data_i     (data_i),
      .word_o     (lane_word),
      .lock_o     (lane_lock),
      .status_o   (status_o),
      .lock_loss_o(lock_loss_o)
  );

  assign word_o = lane_word;
  assign lock_o = lane_lock;

endmodule
