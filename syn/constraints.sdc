# Meadowlands-L1D timing at 400 MHz on ASAP7 (times in ps, loads in fF)

set clock_period 2500
set clock_port   clk_i
set reset_port   rst_ni

# Port budgets
set input_max  [expr {0.30 * $clock_period}]
set input_min  50
set output_max [expr {0.30 * $clock_period}]
set output_min 0
set port_load  4.0

create_clock -name clk_i -period $clock_period [get_ports $clock_port]

# The ports are timed against a virtual copy of the clock, which layout keeps
# at the tree's insertion delay once the tree is built. The neighbours run on
# a tree like ours, so a port delay counts from the edge that our registers
# see. Against the ideal clock a 50 ps minimum input delay would meet the
# tree's whole latency (about 460 ps at WC), and hold repair would pad every
# input path by it.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk_i clk_ports}]

# Every input but the clock gets both delays, the reset included
set timed_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]

set_input_delay -max $input_max -clock clk_ports $timed_inputs
set_input_delay -min $input_min -clock clk_ports $timed_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $timed_inputs
set_load $port_load [all_outputs]

# The reset net reaches every register and has no buffer tree until placement
# repairs it, so its recovery and removal paths are false until then. Layout
# removes this exception before clock tree synthesis (syn/reset_timing.tcl).
set_false_path -from [get_ports $reset_port]
