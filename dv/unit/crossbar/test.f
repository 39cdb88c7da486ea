-f rtl/common.f
rtl/router/cj_column_buffer.sv
rtl/router/cj_xbar_output.sv
rtl/router/cj_crossbar.sv
dv/common/cj_test_cfg_pkg.sv
dv/unit/crossbar/xbar_env.sv
dv/unit/crossbar/tb.sv
