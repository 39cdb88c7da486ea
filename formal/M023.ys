# Initiator side of the original and of the mutant, each flattened into one module
read_slang --best-effort-hierarchy --ignore-assertions --ignore-timing -U SYNTHESIS gold/rtl/common/cj_pkg.sv gold/rtl/common/cj_sram_sp.sv gold/rtl/common/cj_rf_1r1w.sv gold/rtl/common/cj_clock_gate.sv gold/rtl/common/cj_fifo.sv gold/rtl/common/cj_skid.sv gold/rtl/common/cj_rr_arb.sv gold/rtl/common/cj_age_arb.sv gold/rtl/router/cj_bellow_mem.sv gold/rtl/endpoint/cj_ep_ring.sv gold/rtl/endpoint/cj_ep_split.sv gold/rtl/endpoint/cj_ep_hold.sv gold/rtl/endpoint/cj_ep_request.sv gold/rtl/endpoint/cj_ep_lines.sv gold/rtl/endpoint/cj_ep_check.sv gold/rtl/endpoint/cj_ep_track.sv gold/rtl/endpoint/cj_ep_reorder.sv gold/rtl/endpoint/cj_ep_initiator.sv gold/cj_test_cfg_pkg.sv --top cj_ep_initiator -G Cfg=cj_test_cfg_pkg::TrackCfg
hierarchy -top cj_ep_initiator

# The RAM wrappers are cut out. Their pins must match in both copies and their read data is a
# free input shared by both, which allows more than a RAM could return and keeps the proof small.
blackbox cj_sram_sp* cj_rf_1r1w*
proc
flatten
expose -evert cj_ep_initiator/t:cj_sram_sp* cj_ep_initiator/t:cj_rf_1r1w*
memory -nomap
memory_map
opt_clean

# Out-of-range selects read 0 in both copies. Left undefined, each copy would get its own
# free value there and the miter would report a difference that no netlist has.
chtype -map $shiftx $shift
setundef -zero
opt_clean
tee -q -o interface.txt select -list i:* o:*

# The word counters may differ, so they and the state they depend on are compared only
# where the helper properties say
cd cj_ep_initiator
rename -output u_track.u_check.rx_word_q probe_rx_word
rename -output u_track.u_check.r1_word_q probe_r1_word
rename -output u_track.u_check.packet_accept_q probe_packet_accept
rename -output u_track.u_check.r1_valid_q probe_r1_valid
rename -output u_track.u_check.r1_flit_q probe_r1_flit
rename -output u_reorder.g_mem[0].u_data.bellow_valid_q probe_bellow_valid
cd

# Every other flop and the clock-gate latches are compared in every step
select -set latches cj_ep_initiator/t:$dlatch %x:+[Q] cj_ep_initiator/w:* %i
expose @latches
expose -dff cj_ep_initiator/w:* cj_ep_initiator/w:probe_* %d
rename cj_ep_initiator gold
design -stash gold

read_slang --best-effort-hierarchy --ignore-assertions --ignore-timing -U SYNTHESIS gate/rtl/common/cj_pkg.sv gate/rtl/common/cj_sram_sp.sv gate/rtl/common/cj_rf_1r1w.sv gate/rtl/common/cj_clock_gate.sv gate/rtl/common/cj_fifo.sv gate/rtl/common/cj_skid.sv gate/rtl/common/cj_rr_arb.sv gate/rtl/common/cj_age_arb.sv gate/rtl/router/cj_bellow_mem.sv gate/rtl/endpoint/cj_ep_ring.sv gate/rtl/endpoint/cj_ep_split.sv gate/rtl/endpoint/cj_ep_hold.sv gate/rtl/endpoint/cj_ep_request.sv gate/rtl/endpoint/cj_ep_lines.sv gate/rtl/endpoint/cj_ep_check.sv gate/rtl/endpoint/cj_ep_track.sv gate/rtl/endpoint/cj_ep_reorder.sv gate/rtl/endpoint/cj_ep_initiator.sv gate/cj_test_cfg_pkg.sv --top cj_ep_initiator -G Cfg=cj_test_cfg_pkg::TrackCfg
hierarchy -top cj_ep_initiator
blackbox cj_sram_sp* cj_rf_1r1w*
proc
flatten
expose -evert cj_ep_initiator/t:cj_sram_sp* cj_ep_initiator/t:cj_rf_1r1w*
memory -nomap
memory_map
opt_clean
chtype -map $shiftx $shift
setundef -zero
opt_clean
cd cj_ep_initiator
rename -output u_track.u_check.rx_word_q probe_rx_word
rename -output u_track.u_check.r1_word_q probe_r1_word
rename -output u_track.u_check.packet_accept_q probe_packet_accept
rename -output u_track.u_check.r1_valid_q probe_r1_valid
rename -output u_track.u_check.r1_flit_q probe_r1_flit
rename -output u_reorder.g_mem[0].u_data.bellow_valid_q probe_bellow_valid
cd
select -set latches cj_ep_initiator/t:$dlatch %x:+[Q] cj_ep_initiator/w:* %i
expose @latches
expose -dff cj_ep_initiator/w:* cj_ep_initiator/w:probe_* %d
rename cj_ep_initiator gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
write_rtlil design.il
write_json design.json
