yosys -import

foreach lib [concat $::env(SYN_SEQ_LIB) $::env(SYN_MACRO_LIBS)] {
  read_liberty -lib $lib
}

# Hierarchy is kept, so each distinct module is mapped once and OpenSTA links the copies
set top [expr {[info exists ::env(SYN_TOP)] ? $::env(SYN_TOP) : "cj_dfr"}]
set files [expr {[info exists ::env(SYN_FILES)] ? $::env(SYN_FILES) : "rtl/cj_dfr.f"}]

# Top parameters of a unit timed alone, for example SYN_PARAMS="PortIndex=23" for a deep input port
set params {}
if {[info exists ::env(SYN_PARAMS)]} {
  foreach param $::env(SYN_PARAMS) {
    lappend params -G $param
  }
}
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --ignore-timing \
  --unroll-limit=100000 -f $files --top $top {*}$params
write_rtlil $::env(SYN_OUT)/elab.il
