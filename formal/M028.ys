# Register block of the original and of the mutant, each flattened into one module
read_slang --ignore-assertions --ignore-timing -U SYNTHESIS gold/rtl/common/cj_pkg.sv gold/rtl/top/cj_event_counter.sv gold/rtl/top/cj_regs_counters.sv gold/rtl/top/cj_regs.sv --top cj_regs
hierarchy -top cj_regs
proc
flatten
memory -nomap
memory_map
opt_clean

# Out-of-range selects read 0 in both copies. Left undefined, each copy would get its own
# free value there and the miter would report a difference that no netlist has.
chtype -map $shiftx $shift
setundef -zero
rename cj_regs gold
design -stash gold

read_slang --ignore-assertions --ignore-timing -U SYNTHESIS gate/rtl/common/cj_pkg.sv gate/rtl/top/cj_event_counter.sv gate/rtl/top/cj_regs_counters.sv gate/rtl/top/cj_regs.sv --top cj_regs
hierarchy -top cj_regs
proc
flatten
memory -nomap
memory_map
opt_clean
chtype -map $shiftx $shift
setundef -zero
rename cj_regs gate
design -stash gate

# Every flop becomes a shared input for its output and an output for its next value, reset
# value and reset condition. The miter then compares one step from any common state, which
# covers every power-up value because the mutant changes no reset.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_dff -nodffe -nosdff
dffunmap -ce-only
expose -evert-dff -shared gold/t:$adff gold/t:$dff gate/t:$adff gate/t:$dff
opt_clean
select -assert-none t:$*ff* t:$*dff* t:$mem* t:$*latch*
miter -equiv -flatten -make_assert gold gate miter
write_rtlil design.il
