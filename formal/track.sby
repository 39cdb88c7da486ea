[tasks]
prove
fault

[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang --ignore-timing -D SYNTHESIS cj_pkg.sv cj_rf_1r1w.sv cj_fifo.sv cj_ep_ring.sv cj_ep_lines.sv cj_ep_check.sv cj_ep_track.sv cj_test_cfg_pkg.sv track.sv --top track_tags

# The burst lists, the tail file and the completion counters only decide when bursts are ready and
# can hold a free back, so their results are cut into free inputs, which leaves more behaviour
cutpoint w:u_track.ready_valid_o w:u_track.ready_index_o w:u_track.line_info_o w:u_track.line_next_o w:u_track.line_resp_o w:u_track.retire_next w:u_track.lines_busy w:u_track.list_tail_read w:u_track.complete_info_read w:u_track.count_read
prep -top track_tags

[files]
track.sv
../rtl/common/cj_pkg.sv
../rtl/common/cj_rf_1r1w.sv
../rtl/common/cj_fifo.sv
../rtl/endpoint/cj_ep_ring.sv
../rtl/endpoint/cj_ep_lines.sv
../rtl/endpoint/cj_ep_check.sv
../rtl/endpoint/cj_ep_track.sv
../dv/common/cj_test_cfg_pkg.sv
