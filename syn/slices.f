-f rtl/cj_dfr.f
syn/cj_syn_counters.sv
syn/cj_syn_progressive.sv
