+define+CJ_RAM_MACROS
-f rtl/router.f
dv/common/cj_test_cfg_pkg.sv
dv/common/cj_route_model.sv
dv/common/cj_net_builder.sv
dv/common/cj_link_pkg.sv
dv/common/cj_router_scoreboard.sv
dv/common/cj_link_model.sv
dv/common/cj_link_check.sv
dv/top/group_quiet.sv
dv/router/tb_router.sv
-f dv/common/macros/macros.f
