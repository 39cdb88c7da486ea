+define+CJ_PRODUCT
-f rtl/common.f
rtl/router/cj_sa_input_pick.sv
rtl/router/cj_vc_alloc.sv
rtl/router/cj_switch_alloc.sv
dv/common/cj_test_cfg_pkg.sv
dv/unit/alloc/alloc_env.sv
dv/unit/alloc/tb.sv
