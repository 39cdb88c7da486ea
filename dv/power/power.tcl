# Dynamic and leakage power of cj_syn_router8 at the typical corner, from one replay's VCD
set lib_dir $::env(POWER_LIB_DIR)
foreach lib [glob $lib_dir/*.lib] {
  read_liberty $lib
}
foreach lib $::env(POWER_MACRO_LIBS) {
  read_liberty $lib
}
set link_make_black_boxes 0
read_verilog $::env(POWER_NETLIST)
link_design cj_syn_router8
create_clock -name core -period 2604 [get_ports clk_i]
read_vcd -scope cj_replay_tb/dut $::env(POWER_VCD)
report_power
