// -----------------------------------------------------------------------------
// kvr_bps_window_cover.sv : cover points of the window unit
// -----------------------------------------------------------------------------

module kvr_bps_window_cover
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg = KvrBpsDefaultCfg
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 valid,
    input logic                 first,
    input logic                 retire,
    input logic                 symbol,
    input logic [HalfWidth-1:0] half_window
);

  localparam logic [HalfWidth-1:0] HalfMax = HalfWidth'(Cfg.MaxHalfWindow);

  default clocking @(posedge clk_i);
  endclocking

  cov_bps_window_half_one :
  cover property (disable iff (!rst_ni) valid && first && half_window == HalfWidth'(1));
  cov_bps_window_half_max :
  cover property (disable iff (!rst_ni) valid && first && half_window == HalfMax);
  cov_bps_window_retire_max :
  cover property (disable iff (!rst_ni) valid && retire && half_window == HalfMax);
  cov_bps_window_flush_slot :
  cover property (disable iff (!rst_ni) valid && !symbol);

endmodule

bind kvr_bps_window kvr_bps_window_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid      (dist_i.valid),
    .first      (dist_i.slot.first),
    .retire     (dist_i.slot.retire),
    .symbol     (dist_i.slot.sym_valid),
    .half_window(dist_i.slot.half_window)
);
