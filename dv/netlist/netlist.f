-f rtl/cj_dfr.f
dv/common/cj_test_cfg_pkg.sv
dv/netlist/netlist_node.sv
