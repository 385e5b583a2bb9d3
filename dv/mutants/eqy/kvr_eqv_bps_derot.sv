// -----------------------------------------------------------------------------
// kvr_eqv_bps_derot.sv : derotation unit wrapper for equivalence proofs
// -----------------------------------------------------------------------------

`include "kvr_bps_typedef.svh"

package kvr_eqv_bps_derot_pkg;
  `KVR_BPS_TYPEDEF_ALL(kvr_bps_pkg::KvrBpsDefaultCfg)
endpackage

module kvr_eqv_bps_derot
  import kvr_eqv_bps_derot_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  kvr_bps_slot_t               slot_i,
    input  kvr_bps_phase_t              phase_i,
    output logic                        beat_valid_o,
    output kvr_bps_beat_t               beat_o,
    output kvr_bps_pkg::kvr_bps_check_t check_o
);

  kvr_bps_derot #(
      .Cfg    (kvr_bps_pkg::KvrBpsDefaultCfg),
      .slot_t (kvr_bps_slot_t),
      .phase_t(kvr_bps_phase_t),
      .beat_t (kvr_bps_beat_t),
      .check_t(kvr_bps_pkg::kvr_bps_check_t)
  ) u_derot (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (slot_i),
      .phase_i     (phase_i),
      .beat_valid_o(beat_valid_o),
      .beat_o      (beat_o),
      .check_o     (check_o)
  );

endmodule
