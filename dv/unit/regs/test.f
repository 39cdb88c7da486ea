-f rtl/common.f
rtl/top/cj_event_counter.sv
rtl/top/cj_regs_counters.sv
rtl/top/cj_regs.sv
dv/unit/regs/tb.sv
