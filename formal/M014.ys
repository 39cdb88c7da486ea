# Allocator of the original and of the mutant, each flattened into one module
read_slang --ignore-assertions --ignore-timing -U SYNTHESIS gold/rtl/common/cj_pkg.sv gold/rtl/common/cj_rr_arb.sv gold/rtl/common/cj_age_arb.sv gold/rtl/router/cj_sa_input_pick.sv gold/rtl/router/cj_switch_alloc.sv gold/cj_formal_cfg_pkg.sv --top cj_switch_alloc -G Cfg=cj_formal_cfg_pkg::SwitchCfg
hierarchy -top cj_switch_alloc
proc
flatten

# Out-of-range selects read 0 in both copies. Left undefined, each copy would get its own
# free value there and the miter would report a difference that no netlist has.
chtype -map $shiftx $shift
setundef -zero
opt_clean
tee -q -o interface.txt select -list i:* o:*

# The speculation flags are compared only where the helper properties say
cd cj_switch_alloc
rename -output g_input[0].u_pick.pick_valid_q probe_valid_0
rename -output g_input[0].u_pick.pick_spec_q probe_spec_0
rename -output g_input[1].u_pick.pick_valid_q probe_valid_1
rename -output g_input[1].u_pick.pick_spec_q probe_spec_1
rename -output g_input[2].u_pick.pick_valid_q probe_valid_2
rename -output g_input[2].u_pick.pick_spec_q probe_spec_2
rename -output g_input[3].u_pick.pick_valid_q probe_valid_3
rename -output g_input[3].u_pick.pick_spec_q probe_spec_3
cd
expose -dff cj_switch_alloc/w:* cj_switch_alloc/w:*pick_spec* %d
rename cj_switch_alloc gold
design -stash gold

read_slang --ignore-assertions --ignore-timing -U SYNTHESIS gate/rtl/common/cj_pkg.sv gate/rtl/common/cj_rr_arb.sv gate/rtl/common/cj_age_arb.sv gate/rtl/router/cj_sa_input_pick.sv gate/rtl/router/cj_switch_alloc.sv gate/cj_formal_cfg_pkg.sv --top cj_switch_alloc -G Cfg=cj_formal_cfg_pkg::SwitchCfg
hierarchy -top cj_switch_alloc
proc
flatten
chtype -map $shiftx $shift
setundef -zero
opt_clean
cd cj_switch_alloc
rename -output g_input[0].u_pick.pick_valid_q probe_valid_0
rename -output g_input[0].u_pick.pick_spec_q probe_spec_0
rename -output g_input[1].u_pick.pick_valid_q probe_valid_1
rename -output g_input[1].u_pick.pick_spec_q probe_spec_1
rename -output g_input[2].u_pick.pick_valid_q probe_valid_2
rename -output g_input[2].u_pick.pick_spec_q probe_spec_2
rename -output g_input[3].u_pick.pick_valid_q probe_valid_3
rename -output g_input[3].u_pick.pick_spec_q probe_spec_3
cd
expose -dff cj_switch_alloc/w:* cj_switch_alloc/w:*pick_spec* %d
rename cj_switch_alloc gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
write_rtlil design.il
write_json design.json
