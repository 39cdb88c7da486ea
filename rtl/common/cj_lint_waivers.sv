// Lint waivers for Verilator, listed before any design file
`ifdef VERILATOR
`verilator_config
lint_off -rule UNUSEDPARAM -file "*/cj_pkg.sv"  // a build uses only part of the shared package
lint_off -rule UNUSEDSIGNAL -file "*/cj_pkg.sv"  // package helpers take whole structs and read a few fields
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"  // disable iff on the asynchronous reset counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*/cj_reset_sync.sv"  // the synchronized reset feeds asynchronous resets and assertion disables downstream
`endif
