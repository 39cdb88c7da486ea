--hierarchical
--output-groups 24
--build-jobs 1
-MAKEFLAGS OPT_FAST=-O1
dv/top/group_level/group.vlt
-f rtl/cj_dfr.f
+incdir+dv/top
dv/common/cj_link_pkg.sv
dv/endpoint/ep_ref_pkg.sv
dv/common/cj_link_check.sv
dv/common/cj_axi_check.sv
dv/top/group_rule_pkg.sv
dv/top/group_node.sv
dv/top/group_pkg.sv
dv/top/group_quiet.sv
dv/top/group_loads.sv
dv/top/group_axi.sv
dv/top/group_route.sv
dv/top/group_level/tb.sv
