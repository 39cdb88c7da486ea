-f rtl/endpoint.f
dv/common/cj_test_cfg_pkg.sv
dv/common/cj_track_check.sv
dv/unit/track_reorder/tb.sv
