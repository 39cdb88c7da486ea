[options]
mode prove
multiclock on
depth 8
timeout 600

[engines]
smtbmc yices

[script]
read_rtlil design.il
read_verilog -formal harness.sv
prep -top harness

[files]
design.il
harness.sv
helper.vh
