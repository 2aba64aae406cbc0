# Layout hook of make pnr (syn/pnr.mk sources it before the clock-tree and global-route
# steps of the stock OpenROAD flow): the flow's timing repair, called as the flow calls it,
# with a buffer allowance of 50% of the unit's instances instead of the resizer's default
# of 20%. The layout constraints (syn/ri_unit_pnr.sdc) give every port a minimum delay of
# 0, so a register fed straight from an input port must be delayed by its clock-tree
# insertion delay at the BC corner (about 200 ps on a gated clock): on the MAC array that
# is 207 endpoints and more than the default allowance of buffers. The allowance bounds
# the repair; it changes no constraint and no check.
if { [info procs ri_flow_repair_timing_helper] == "" } {
  rename repair_timing_helper ri_flow_repair_timing_helper
  proc repair_timing_helper { args } {
    ri_flow_repair_timing_helper {*}$args -max_buffer_percent 50
  }
}
