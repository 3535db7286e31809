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

set_clock_uncertainty 50 [get_clocks clk_i]

# Port delays count from the clock as our registers see it, because the
# neighbours run on a tree like ours. Each delay is taken relative to the
# clock pin of one register of load lane 0 (-reference_pin), so once the
# tree is built every corner launches and captures at the ports with its own
# tree latency. Against the clock port the 50 ps minimum input delay would
# meet the tree's whole latency (about 460 ps at WC), and hold repair would
# pad every input path by it. While the clock is ideal this is the same as
# counting from the clock port, which synthesis does where it finds the
# register or not. Layout (RESULTS_DIR set) stops if the name is lost. The
# register sits one level down once the load lanes are kept as modules.
set reference_register {u_pipe/g_load[0].u_lane.s1_q[0]$_DFF_PN0_}
set reference_pin {}
foreach name [list {u_pipe/g_load[0].u_lane/s1_q[0]$_DFF_PN0_} $reference_register] {
  set reference_pin [get_pins -quiet $name/CLK]
  if {[llength $reference_pin] == 1} {
    set reference_register $name
    break
  }
}
if {[llength $reference_pin] == 1} {
  set port_clock [list -clock clk_i -reference_pin $reference_pin]
} elseif {[info exists ::env(RESULTS_DIR)]} {
  error "no clock pin $reference_register/CLK to time the ports from"
} else {
  set port_clock [list -clock clk_i]
}

# Every input but the clock gets both delays, the reset included
set timed_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]

set_input_delay -max $input_max {*}$port_clock $timed_inputs
set_input_delay -min $input_min {*}$port_clock $timed_inputs
set_output_delay -max $output_max {*}$port_clock [all_outputs]
set_output_delay -min $output_min {*}$port_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $timed_inputs
set_load $port_load [all_outputs]

# The reset net reaches every register and has no buffer tree until placement
# repairs it, so its recovery and removal paths are false until then. Layout
# removes this exception before clock tree synthesis (syn/reset_timing.tcl).
set_false_path -from [get_ports $reset_port]
