# -----------------------------------------------------------------------------
# elab.tcl : whole-design elaboration and structural checks
# -----------------------------------------------------------------------------

yosys -import
set root [file normalize [file join [file dirname [info script]] ..]]
set lib  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Macros and the clock-gate cell as black boxes with known pin directions
read_liberty -lib $lib/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
foreach macro [glob $lib/fakeram*.lib $lib/fakeregfile*.lib] {
  read_liberty -lib $macro
}

# One block per run, the decoder unless KVR_TOP names another top
set top kvr_top
if {[info exists ::env(KVR_TOP)]} {
  set top $::env(KVR_TOP)
}

read_slang -F $root/rtl/$top.f --top $top
hierarchy -check -top $top
yosys proc
opt_clean

# No latch anywhere: the clock gate is the library cell in this view
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u

# Undriven nets, multiple drivers and combinational loops
check -assert
