-f rtl/router.f
dv/common/cj_test_cfg_pkg.sv
dv/netlist/netlist_router.sv
