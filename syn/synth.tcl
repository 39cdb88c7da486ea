yosys -import

set out $::env(SYN_OUT)
set top [expr {[info exists ::env(SYN_TOP)] ? $::env(SYN_TOP) : "cj_dfr"}]
set liberty_args {}
foreach lib [concat $::env(SYN_CELL_LIBS) $::env(SYN_MACRO_LIBS)] {
  read_liberty -lib $lib
  lappend liberty_args -liberty $lib
}
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

read_rtlil $::env(SYN_INPUT)
hierarchy -check -top $top

# Generic synthesis without flattening
synth -top $top -noabc -extra-map $::env(SYN_KOGGE_STONE)
opt -purge

# Flops are named after the register bit they hold while their outputs still drive it, so timing
# reports show them by name. Naming them after mapping picked the reset net for some.
yosys rename -wire -suffix _reg {t:$_*DFF*}

# Flops, then logic against the clock period in ps. With a driver and load given, abc buffers
# and sizes after mapping, so a wide fanout is not timed behind one small gate.
dfflibmap -liberty $::env(SYN_SEQ_LIB) {*}$dont_use
opt
setundef -zero
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -constr $out/abc.constr {*}$liberty_args {*}$dont_use -D 2604
splitnets
opt_clean -purge
autoname t:*DFF*
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

tee -o $out/synth_check.txt check -mapped
tee -o $out/synth_stat.txt stat -top $top {*}$liberty_args
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
