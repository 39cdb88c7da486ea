-f rtl/common.f
rtl/router/cj_route_compute.sv
rtl/router/cj_ugal.sv
rtl/router/cj_progressive.sv
rtl/endpoint/cj_ep_route.sv
dv/common/cj_route_model.sv
dv/common/cj_net_builder.sv
dv/common/cj_ugal_ref_pkg.sv
dv/unit/ugal/tb.sv
