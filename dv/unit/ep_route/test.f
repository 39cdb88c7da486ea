-f rtl/endpoint.f
dv/common/cj_route_model.sv
dv/common/cj_net_builder.sv
dv/common/cj_ugal_ref_pkg.sv
dv/unit/ep_route/tb.sv
