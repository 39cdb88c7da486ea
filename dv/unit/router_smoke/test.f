-f rtl/router.f
dv/common/cj_test_cfg_pkg.sv
dv/common/cj_link_pkg.sv
dv/common/cj_link_check.sv
dv/unit/router_smoke/tb.sv
