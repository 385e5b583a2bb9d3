// -----------------------------------------------------------------------------
// kvr_eqv_cnu.sv : check-node unit wrapper for equivalence proofs
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"

package kvr_eqv_types_pkg;
  `KVR_TYPEDEF_ALL(kvr_pkg::KvrDefaultCfg)
endpackage

module kvr_eqv_cnu
  import kvr_eqv_types_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  kvr_rd_edge_t rd_edge_i,
    input  kvr_wt_t      rd_wt_i,
    input  kvr_app_col_t app_i,
    input  kvr_wr_step_t wr_step_i,
    input  kvr_wt_t      wr_wt_i,
    output kvr_wb_t      wb_o,
    output kvr_cnu_rpt_t rpt_o
);

  kvr_cnu #(
      .Cfg      (kvr_pkg::KvrDefaultCfg),
      .rd_edge_t(kvr_rd_edge_t),
      .wr_step_t(kvr_wr_step_t),
      .wb_t     (kvr_wb_t),
      .cnu_rpt_t(kvr_cnu_rpt_t),
      .app_col_t(kvr_app_col_t),
      .wt_t     (kvr_wt_t)
  ) u_cnu (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_edge_i(rd_edge_i),
      .rd_wt_i  (rd_wt_i),
      .app_i    (app_i),
      .wr_step_i(wr_step_i),
      .wr_wt_i  (wr_wt_i),
      .wb_o     (wb_o),
      .rpt_o    (rpt_o)
  );

endmodule
