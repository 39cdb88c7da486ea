-f rtl/common.f
dv/unit/common_fifo/tb.sv
