[tasks]
prove
fault

[options]
prove: mode prove
fault: mode bmc
fault: depth 16

[engines]
prove: abc pdr
fault: smtbmc yices

[script]
read_slang --ignore-timing -D SYNTHESIS cj_pkg.sv cj_formal_cfg_pkg.sv cj_credit_mgr.sv credit.sv --top credit_conservation
prep -top credit_conservation

[files]
credit.sv
cj_formal_cfg_pkg.sv
../rtl/common/cj_pkg.sv
../rtl/router/cj_credit_mgr.sv
