# cj_dfr timing constraints at the slow corner (times in ps, loads in fF)

# A unit timed alone can take gated clocks as ports (slice_clk_i, column_clk_i). They are copies
# of the core clock behind a clock gate in the router, so they get the same clock.
set clock_ports [get_ports *clk_i*]
create_clock -name core_clock -period 2604 $clock_ports

# Every port meets a flop on the far side within the same clock, so we give the outside 40% of
# the cycle (1,042 ps) on each side. A pin-to-flop path then has 1,562 ps, and a pass-through
# from an input to an output, such as a ready that follows a valid, has 520 ps.
set data_inputs [all_inputs]
foreach port [concat $clock_ports [get_ports rst_ni]] {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $port]
}
set_input_delay 1042 -clock core_clock $data_inputs
set_output_delay 1042 -clock core_clock [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# Before placement the reset tree is not buffered, so the reset is not timed
set_false_path -from [get_ports rst_ni]

# Configuration is driven from cj_regs flops in cj_dfr. We allow about 100 ps for the flop's clock to
# output into a buffered load and 250 ps for the route from cj_regs to the farthest port of the router.
# The layout constraints use the same figure.
set config_delay 350
set config_inputs [get_ports -quiet cfg_i*]
if {[llength $config_inputs] > 0} {
  set_input_delay $config_delay -clock core_clock $config_inputs
}
