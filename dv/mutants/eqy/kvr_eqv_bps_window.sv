// -----------------------------------------------------------------------------
// kvr_eqv_bps_window.sv : window unit wrapper for equivalence proofs
// -----------------------------------------------------------------------------

`include "kvr_bps_typedef.svh"

package kvr_eqv_bps_window_pkg;
  `KVR_BPS_TYPEDEF_ALL(kvr_bps_pkg::KvrBpsDefaultCfg)
endpackage

module kvr_eqv_bps_window
  import kvr_eqv_bps_window_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  kvr_bps_dist_t dist_i,
    output kvr_bps_est_t  est_o
);

  kvr_bps_window #(
      .Cfg   (kvr_bps_pkg::KvrBpsDefaultCfg),
      .dist_t(kvr_bps_dist_t),
      .est_t (kvr_bps_est_t)
  ) u_window (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .dist_i(dist_i),
      .est_o (est_o)
  );

endmodule
