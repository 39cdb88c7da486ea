-f rtl/endpoint.f
dv/common/cj_test_cfg_pkg.sv
dv/unit/netif_age/tb.sv
