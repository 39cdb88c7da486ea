set out $::env(SYN_OUT)
set top $::env(SYN_TOP)
set platform $::env(FLOW_HOME)/platforms/asap7

# Cells before macros, so the SDC units are ps and fF
source $platform/liberty_suppressions.tcl
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $::env(SYN_CELL_LIBS) {
  read_liberty $lib
}
foreach lib $::env(SYN_MACRO_LIBS) {
  read_lef $platform/lef/[file rootname [file tail $lib]].lef
  read_liberty $lib
}

# Each child module is a cell here, with the input loads of its own repaired netlist, so this run
# buffers the nets that join the child instances as well as those of the module's own cells
set models {}
foreach model $::env(SYN_MODELS) {
  read_lef $model.lef
  read_liberty $model.lib
  lappend models [file tail $model]
}
read_verilog $::env(SYN_NETLIST)
link_design $top
source $platform/setRC.tcl

# Boundary as in cj_dfr.sdc. The parent sees the real load on an output, so 3.9 fF stands in here.
# A gated clock leaves a child on a *clk_o* pin, and its model launches data there, so we make that
# pin a clock source as well, or the clock net would be buffered as data.
set clock_ports [get_ports -quiet *clk_i*]
set clock_sources [concat $clock_ports [get_pins -quiet */*clk_o*]]
if {[llength $clock_sources] > 0} {
  create_clock -name core_clock -period 2604 $clock_sources
}
set data_inputs [all_inputs]
foreach port $clock_ports {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $port]
}
if {[llength $data_inputs] > 0} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
}
set_load 3.9 [all_outputs]

# repair_design does not buffer a net driven by a port before placement, and the parent only sees
# this module's input pins as one lumped load. So an input whose loads exceed the 3.9 fF of a
# boundary gets a buffer at the port, where its tree then starts. Every other input is left alone,
# because in the flat netlist the parent's driver reaches those loads straight.
proc port_nets {ports} {
  set nets {}
  foreach port $ports {
    lappend nets {*}[get_nets -quiet [get_full_name $port]]
  }
  return $nets
}
# get_lib_pins takes a millisecond a call, so capacitances are kept by cell and pin
set pin_capacitance [dict create]
proc net_load {net} {
  global pin_capacitance
  set load 0
  foreach pin [get_pins -quiet -of_objects $net] {
    set lib_pin [get_property [get_cells -of_objects $pin] ref_name]/[get_property $pin lib_pin_name]
    if {![dict exists $pin_capacitance $lib_pin]} {
      dict set pin_capacitance $lib_pin [get_property [get_lib_pins $lib_pin] capacitance]
    }
    set load [expr {$load + [dict get $pin_capacitance $lib_pin]}]
  }
  return $load
}
set light_inputs {}
foreach port $data_inputs {
  set net [port_nets $port]
  if {$net ne "" && [net_load $net] <= 3.9} {
    lappend light_inputs $net
  }
}
foreach net [concat $light_inputs [port_nets $clock_ports]] {
  set_dont_touch $net
}
# Own cells and area, without the child instances
proc own_counts {} {
  global models
  set cells 0
  set area 0
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if {[lsearch -exact $models [$master getName]] < 0} {
      incr cells
      set area [expr {$area + double([$master getWidth]) * [$master getHeight]}]
    }
  }
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list $cells [expr {$area / $dbu / $dbu}] [sta::max_slew_violation_count] \
    [sta::max_capacitance_violation_count]]
}

# Nets that join a child pin to anything else, with their fanout and worst slew, clocks left out.
# Wires have no RC before placement, so every pin of a net has the slew of its driver.
proc write_joins {path} {
  global models clock_sources
  set clock_names [lmap source $clock_sources {get_full_name $source}]
  set nets [dict create]
  foreach inst [get_cells -quiet *] {
    if {[lsearch -exact $models [get_property $inst ref_name]] >= 0} {
      foreach net [get_nets -quiet -of_objects [get_pins -quiet -of_objects $inst]] {
        if {$net ne "NULL"} {
          dict set nets [get_full_name $net] $net
        }
      }
    }
  }
  set file [open $path w]
  dict for {name net} $nets {
    set pins [get_pins -quiet -of_objects $net]
    set ports [get_ports -quiet -of_objects $net]
    set drivers [concat [get_pins -quiet -of_objects $net -filter "direction == output"] \
      [get_ports -quiet -of_objects $net -filter "direction == input"]]
    if {[llength $drivers] == 0 || [llength $pins] == 0} {
      continue
    }
    set driver [get_full_name [lindex $drivers 0]]
    if {[lsearch -exact $clock_names $driver] >= 0} {
      continue
    }
    set loads [expr {[llength $pins] + [llength $ports] - [llength $drivers]}]
    set worst [get_property [lindex $pins end] slew_max]
    puts $file [format "%d %.0f %s %s" $loads $worst $name $driver]
  }
  close $file
}

# The flow's pre-placement repair
set before [own_counts]
write_joins $out/joins_before.txt
# The children's models have the same drive, so the resizer would take two children with the same
# pins for one another and swap them. They are kept out of its choice.
set_dont_use [concat {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $models]
buffer_ports -inputs -buffer_cell BUFx2_ASAP7_75t_R
foreach net [concat $light_inputs [port_nets $clock_ports]] {
  unset_dont_touch $net
}
repair_tie_fanout -separation 0 [get_lib_pins */TIELOx1_ASAP7_75t_R/L]
repair_tie_fanout -separation 0 [get_lib_pins */TIEHIx1_ASAP7_75t_R/H]
repair_design -pre_placement
set after [own_counts]
write_joins $out/joins_after.txt
write_verilog $out/$top.v

# Pins and input loads for the parent's model of this module, and its abstract. The abstract is
# CLASS CORE because repair_design leaves the nets of block pins alone.
set file [open $out/pins.txt w]
set lef [open $out/$top.lef w]
puts $lef "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;\nMACRO $top\n  CLASS CORE ;"
puts $lef "  ORIGIN 0 0 ;\n  SIZE 0.216 BY 0.27 ;"
foreach bterm [concat [[ord::get_db_block] getBTerms] model_drive] {
  if {$bterm eq "model_drive"} {
    set name model_drive
    set direction INPUT
  } else {
    set name [$bterm getName]
    set direction [$bterm getIoType]
    set load 0
    if {$direction eq "INPUT" && [$bterm getNet] ne "NULL"} {
      set load [net_load [get_nets [[$bterm getNet] getName]]]
    }
    puts $file "$name [string tolower $direction] $load"
  }
  puts $lef "  PIN $name\n    DIRECTION $direction ;\n    USE SIGNAL ;"
  puts $lef "    PORT\n      LAYER M2 ;\n        RECT 0 0 0.018 0.018 ;\n    END\n  END $name"
}
puts $lef "END $top\nEND LIBRARY"
close $lef
close $file

set file [open $out/counts.txt w]
foreach name {cells area_um2 slew_violations cap_violations} count_before $before count_after $after {
  puts $file "${name}_before $count_before"
  puts $file "${name}_after $count_after"
}
close $file
