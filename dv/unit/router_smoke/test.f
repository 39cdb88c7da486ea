-f rtl/router.f
dv/unit/router_smoke/tb.sv
