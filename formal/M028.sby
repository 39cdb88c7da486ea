[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc yices

[script]
read_rtlil design.il
hierarchy -top miter

[files]
design.il
