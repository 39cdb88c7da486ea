[tasks]
last_write write prove
vc_order order prove
last_write_fault write fault
vc_order_fault order fault

[options]
prove: mode prove
fault: mode bmc
fault: depth 12

[engines]
prove: abc pdr
fault: smtbmc yices

[script]
read_slang --ignore-timing -D SYNTHESIS cj_sram_sp.sv cj_bellow_mem.sv --top cj_bellow_mem -G Depth=8 -G Width=5
hierarchy -top cj_bellow_mem
proc
flatten
rename cj_bellow_mem bellow_dut
read_verilog -formal -sv bellow.sv
write: prep -top bellow_last_write
order: prep -top bellow_vc_order

[files]
bellow.sv
../rtl/common/cj_sram_sp.sv
../rtl/router/cj_bellow_mem.sv
