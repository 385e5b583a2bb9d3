# -----------------------------------------------------------------------------
# kvr_bps_csr_fv.sby : same-cycle register rules of kvr_bps_csr
# -----------------------------------------------------------------------------

# k-induction of three cycles proves that kvr_bps_csr, for every input that
# keeps the AXI4-Lite rules of the master and gives a slip only with its pilot,
# answers and holds state as the reference model of the harness does. The
# harness invariants tie the model to the registers, the event FIFO pointers
# and the held requests of the unit.
#
# The harness takes the cycle before a response turns valid as the cycle in
# which the access is served. A free flag names that cycle, and an assumption
# ties the flag to the response one cycle later, so every check that depends on
# it is judged in that later cycle.
#
# Reset is forced in the first cycle and free in every later one. sby maps the
# asynchronous reset of the unit and the harness with async2sync, so a reset
# is seen in the cycle in which it is asserted. The counters are free in the
# induction step, which is where the wrap at 2^32 is reached.
#
# The cover task reaches every same-cycle meeting of the register rules within
# eight cycles, and a reset with a request in flight.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I . \
  kvr_bps_pkg.sv kvr_bps_csr.sv kvr_bps_csr_fv_core.sv --top kvr_bps_csr_fv_core
read_verilog -formal kvr_bps_csr_fv_top.v
prep -top kvr_bps_csr_fv_top

[files]
../../../rtl/kvr_bps_pkg.sv
../../../rtl/kvr_bps_csr.sv
kvr_bps_csr_fv_core.sv
kvr_bps_csr_fv_top.v
