# Hook before the floorplan: no step may give a kept module new ports or move
# its logic across them, so that each unit of the routed netlist still matches
# its RTL. The setting did not reach the router as a flow variable
# (PNR_KEEP_MODULES).
set_opt_config -keep_module_ports 1

# The floorplan step's eliminate_dead_logic removes the drivers of unit
# outputs that the top leaves unread, even with the ports kept, and the
# equivalence checker then refuses the unit (candidate-undriven-net). Ten of
# the twelve units lost outputs that way, so the step is skipped.
rename eliminate_dead_logic ""
proc eliminate_dead_logic {} {
  puts "eliminate_dead_logic skipped by hooks/keep_modules.tcl"
}
