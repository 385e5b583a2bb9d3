// -----------------------------------------------------------------------------
// kvr_eqv_rot.sv : rotator wrapper for equivalence proofs
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"

module kvr_eqv_rot
  import kvr_pkg::*;
#(
    parameter kvr_cfg_t Cfg = KvrDefaultCfg
) (
    input  logic                                   clk_i,
    input  logic [Cfg.ZMax-1:0][Cfg.AppWidth-1:0]  data_i,
    input  logic [shift_w(Cfg)-1:0]                delta_i,
    input  logic [z_w(Cfg)-1:0]                    z_i,
    output logic [Cfg.ZMax-1:0][Cfg.AppWidth-1:0]  data_o
);

  `KVR_TYPEDEF_ALL(Cfg)

  kvr_rot_req_t req;

  assign req.data  = data_i;
  assign req.delta = delta_i;
  assign req.z     = z_i;

  kvr_rot #(
      .Cfg      (Cfg),
      .rot_req_t(kvr_rot_req_t),
      .app_col_t(kvr_app_col_t)
  ) u_rot (
      .clk_i (clk_i),
      .req_i (req),
      .data_o(data_o)
  );

endmodule
