// -----------------------------------------------------------------------------
// kvr_cnu_block.sv : kvr_cnu hard block with the types of kvr_top
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"

package kvr_cnu_block_pkg;

  localparam kvr_pkg::kvr_cfg_t Cfg = kvr_pkg::KvrDefaultCfg;

  `KVR_TYPEDEF_ALL(Cfg)

endpackage

// The flow elaborates the block by the name kvr_cnu, which finds this
// configuration before the module of the same name in library rtl
// (kvr_cnu.map), so the block gets the type parameters that kvr_top passes.
// The macros and cells are read from their libraries into library work.
config kvr_cnu;
  design rtl.kvr_cnu;
  default liblist rtl work;
  cell kvr_cnu use #(
      .rd_edge_t(kvr_cnu_block_pkg::kvr_rd_edge_t),
      .wr_step_t(kvr_cnu_block_pkg::kvr_wr_step_t),
      .wb_t     (kvr_cnu_block_pkg::kvr_wb_t),
      .cnu_rpt_t(kvr_cnu_block_pkg::kvr_cnu_rpt_t),
      .app_col_t(kvr_cnu_block_pkg::kvr_app_col_t),
      .wt_t     (kvr_cnu_block_pkg::kvr_wt_t)
  );
endconfig
