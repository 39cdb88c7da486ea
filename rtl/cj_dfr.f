-f rtl/endpoint.f
rtl/top/cj_event_counter.sv
rtl/top/cj_regs_counters.sv
rtl/top/cj_regs.sv
rtl/top/cj_loopback.sv
rtl/top/cj_dfr.sv
