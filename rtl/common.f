rtl/common/cj_lint_waivers.sv
rtl/common/cj_pkg.sv
rtl/common/cj_sram_sp.sv
rtl/common/cj_rf_1r1w.sv
rtl/common/cj_clock_gate.sv
rtl/common/cj_reset_sync.sv
rtl/common/cj_fifo.sv
rtl/common/cj_skid.sv
rtl/common/cj_rr_arb.sv
rtl/common/cj_age_arb.sv
rtl/common/cj_epoch_count.sv
