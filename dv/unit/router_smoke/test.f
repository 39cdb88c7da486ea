-f rtl/router.f
dv/common/cj_test_cfg_pkg.sv
dv/unit/router_smoke/tb.sv
