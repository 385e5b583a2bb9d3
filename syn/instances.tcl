# -----------------------------------------------------------------------------
# instances.tcl : placed instance outlines for the DRC census
# -----------------------------------------------------------------------------

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_1_grt.odb 5_1_grt.sdc

set block [ord::get_db_block]
set scale [expr {double([$block getDbUnitsPerMicron])}]
set dump  [open $::env(REPORTS_DIR)/5_instances.txt w]

# Name, master, master class and outline in micrometres
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set box    [$inst getBBox]
  puts $dump [format "%s %s %s %.3f %.3f %.3f %.3f" [$inst getName] [$master getName] \
    [$master getType] [expr {[$box xMin] / $scale}] [expr {[$box yMin] / $scale}] \
    [expr {[$box xMax] / $scale}] [expr {[$box yMax] / $scale}]]
}

close $dump
