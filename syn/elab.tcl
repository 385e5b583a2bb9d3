# -----------------------------------------------------------------------------
# elab.tcl : whole-design elaboration and structural checks
# -----------------------------------------------------------------------------

yosys -import
set root [file normalize [file join [file dirname [info script]] ..]]

read_slang -F $root/rtl/kvr_top.f --top kvr_top
hierarchy -check -top kvr_top
proc
opt_clean

# Latches are intended only inside the clock-gate model
set latches [split [string trim [yosys select -list t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u]] "\n"]
foreach cell $latches {
  if {$cell ne "" && ![string match "kvr_icg*" $cell]} {
    error "unintended latch: $cell"
  }
}

# Undriven nets, multiple drivers and combinational loops
check -assert
