-f rtl/common.f
dv/unit/common_mem/tb.sv
