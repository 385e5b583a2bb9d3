// -----------------------------------------------------------------------------
// kvr_frm_deskew_lint.sv : lint top of the deskew with the block types
// -----------------------------------------------------------------------------

`include "kvr_frm_typedef.svh"

module kvr_frm_deskew_lint
  import kvr_frm_pkg::*;
#(
    parameter kvr_frm_cfg_t Cfg = KvrFrmDefaultCfg,
    localparam int unsigned NumLanes  = Cfg.NumLanes,
    localparam int unsigned WordBits  = WordWidth + 2,
    localparam int unsigned LockBits  = LaneIdWidth + 2,
    localparam int unsigned RowBits   = NumLanes * WordWidth + 2,
    localparam int unsigned StateBits = NumLanes * skew_w(Cfg) + 3
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               enable_i,
    input  logic [ NumLanes-1:0][WordBits-1:0] word_i,
    input  logic [ NumLanes-1:0][LockBits-1:0] lock_i,
    output logic [  RowBits-1:0]               row_o,
    output logic [StateBits-1:0]               state_o
);

  `KVR_FRM_TYPEDEF_ALL(Cfg)

  kvr_frm_lane_word_t    [NumLanes-1:0] lane_word;
  kvr_frm_lane_lock_t    [NumLanes-1:0] lane_lock;
  kvr_frm_row_t                         row;
  kvr_frm_deskew_state_t                deskew_state;

  assign lane_word = word_i;
  assign lane_lock = lock_i;
  assign row_o     = row;
  assign state_o   = deskew_state;

  kvr_frm_deskew #(
      .Cfg           (Cfg),
      .lane_word_t   (kvr_frm_lane_word_t),
      .lane_lock_t   (kvr_frm_lane_lock_t),
      .row_t         (kvr_frm_row_t),
      .deskew_state_t(kvr_frm_deskew_state_t)
  ) u_deskew (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(enable_i),
      .word_i  (lane_word),
      .lock_i  (lane_lock),
      .row_o   (row),
      .state_o (deskew_state)
  );

endmodule
