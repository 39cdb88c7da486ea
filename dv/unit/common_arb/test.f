-f rtl/common.f
dv/unit/common_arb/tb.sv
