+define+CJ_RAM_MACROS
-f rtl/endpoint.f
dv/endpoint/ep_ref_pkg.sv
dv/endpoint/ep_bfm_pkg.sv
dv/endpoint/ep_bench_pkg.sv
dv/common/cj_axi_check.sv
dv/endpoint/ep_axi_bind.sv
dv/endpoint/endpoint_level/tb.sv
-f dv/common/macros/macros.f
