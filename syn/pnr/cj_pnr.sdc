# Layout units at 384 MHz, both corners (times in ps, loads in fF)

set clock_ports [get_ports *clk_i*]
create_clock -name core_clock -period 2604 $clock_ports

# Port budgets
# Every port meets a flop of the same clock outside the unit. The outside takes 40% of the cycle
# (1,042 ps) at the slow corner and at least a fast flop's clock-to-output (30 ps) at the fast one.
# On outputs the far flop needs up to 20 ps of hold, which is a negative minimum delay.
#
# The port delays count from the clock at one of the unit's own flops. In the router the flops
# on the other side of a port hang on the same balanced tree, so their clock arrives when ours
# does. Against the bare clock port, every input would need a hold buffer chain as long as the
# unit's clock tree.
set data_inputs [all_inputs]
foreach port $clock_ports {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $port]
}
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
set reference [lindex [lsort $clock_pins] 0]
set timing_args [list -clock core_clock -reference_pin [get_pins $reference]]
set_input_delay -max 1042 {*}$timing_args $data_inputs
set_input_delay -min 30 {*}$timing_args $data_inputs
set_output_delay -max 1042 {*}$timing_args [all_outputs]
set_output_delay -min -20 {*}$timing_args [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# Configuration is driven from cj_regs flops in cj_dfr. We allow about 100 ps for the flop's clock to
# output into a buffered load and 250 ps for the route from cj_regs to the farthest port of the router,
# as the synthesis constraints do.
set config_delay 350
set config_inputs [get_ports -quiet cfg_i*]
if {[llength $config_inputs] > 0} {
  set_input_delay -max $config_delay {*}$timing_args $config_inputs
}
