# Hook before the floorplan: no step may give a kept module new ports or move
# its logic across them, so that each unit of the routed netlist still matches
# its RTL. Like the virtual clock, this did not reach the router as a flow
# variable (PNR_KEEP_MODULES).
set_opt_config -keep_module_ports 1
