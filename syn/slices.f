-f rtl/cj_dfr.f
syn/cj_syn_counters.sv
syn/cj_syn_progressive.sv
syn/cj_syn_alloc.sv
syn/cj_syn_drain.sv
syn/cj_syn_switch.sv
syn/cj_syn_inject.sv
syn/cj_syn_router8.sv
