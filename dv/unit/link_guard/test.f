-f rtl/common.f
rtl/router/cj_link_guard.sv
dv/unit/link_guard/tb.sv
