-f rtl/endpoint.f
dv/common/cj_test_cfg_pkg.sv
dv/unit/ep_target_netif/tb.sv
