--timescale 1ns/1ps
-f dv/netlist/netlist.f
dv/netlist/netlist_pkg.sv
dv/netlist/netlist_master.sv
dv/netlist/netlist_memory.sv
dv/netlist/tb.sv
