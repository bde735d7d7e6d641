source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Delay through the unit of each leg of the pick handshake, before placement at WC. An input's own delay is
# taken off the arrival, and a register's setup time is added where a leg ends at one.
set inputs {}
set outputs {}
foreach entry $::env(PNR_CHAIN_PORTS) {
  lassign [split $entry :] pattern point
  set ports [get_ports $pattern]
  if {[get_property [lindex $ports 0] direction] == "input"} {
    lappend inputs [list $pattern $point $ports]
  } else {
    lappend outputs [list $pattern $point $ports]
  }
}

proc leg { from to } {
  set path ""
  foreach candidate [find_timing_paths -path_delay max -corner WC {*}$from {*}$to -group_path_count 1 \
                       -endpoint_path_count 1] {
    if {$path == "" || [get_property $candidate slack] < [get_property $path slack]} {
      set path $candidate
    }
  }
  if {$path == ""} {
    return "none"
  }
  set points [get_property $path points]
  set arrival [get_property [lindex $points end] arrival]
  set required [expr {$arrival + [get_property $path slack]}]
  set delay $arrival
  if {[string first / [get_full_name [get_property $path startpoint]]] < 0} {
    set delay [expr {$delay - [get_property [lindex $points 0] arrival]}]
  }
  if {[string first / [get_full_name [get_property $path endpoint]]] >= 0} {
    set delay [expr {$delay + [get_property [get_property $path endpoint_clock] period] - $required}]
  }
  return [format %.1f $delay]
}

set registers [all_registers -clock_pins]
foreach out $outputs {
  lassign $out pattern point ports
  puts "LEG registers -> $pattern:$point [leg [list -from $registers] [list -to $ports]]"
}
foreach in $inputs {
  lassign $in pattern point ports
  puts "LEG $pattern:$point -> registers [leg [list -from $ports] [list -to [all_registers -data_pins]]]"
  foreach out $outputs {
    lassign $out out_pattern out_point out_ports
    puts "LEG $pattern:$point -> $out_pattern:$out_point [leg [list -from $ports] [list -to $out_ports]]"
  }
}
