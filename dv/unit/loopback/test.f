-f rtl/common.f
rtl/top/cj_loopback.sv
dv/unit/loopback/tb.sv
