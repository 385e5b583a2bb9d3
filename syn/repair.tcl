# -----------------------------------------------------------------------------
# repair.tcl : hold repair cap of the top's clock tree and routing steps
# -----------------------------------------------------------------------------

# After the clock tree balances the top's flops to the insertion delay inside
# the kvr_cnu block, every input port of the top needs several hundred
# picoseconds of hold delay. That takes more buffers than the repair's
# default cap of 20% of the instances, so the cap is raised to 40%.
if {[info commands kvr_flow_repair_timing] == ""} {
  rename repair_timing_helper kvr_flow_repair_timing
  proc repair_timing_helper {args} {
    kvr_flow_repair_timing {*}$args -max_buffer_percent 40
  }
}
