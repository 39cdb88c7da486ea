-f rtl/endpoint.f
dv/endpoint/ep_ref_pkg.sv
dv/endpoint/ep_bfm_pkg.sv
dv/endpoint/ep_bench_pkg.sv
dv/endpoint/endpoint_power/ep_power_probe.sv
dv/endpoint/endpoint_power/tb.sv
