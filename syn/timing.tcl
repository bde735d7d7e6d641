source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(REPORTS_DIR)/ag_timing.rpt
set path_count 30
set out [open $report_file w]

proc section { out title } {
  puts $out "\n=== $title ==="
}

proc path_line { path } {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set slack [get_property $path slack]
  # Every point after the launch is one pin, and each cell adds an input and an output pin.
  set levels [expr {([llength [get_property $path points]] - 2) / 2}]
  return [format "%10.1f %4d  %s -> %s" $slack $levels $start $end]
}

# SUMMARY
section $out "DESIGN"
set cells [llength [get_cells *]]
set macros 0
foreach cell [get_cells *] {
  if {[string match fake* [get_property [get_lib_cells -of_objects $cell] name]]} {
    incr macros
  }
}
puts $out "instances $cells"
puts $out "macros $macros"

section $out "SETUP WC"
puts $out "worst_slack [format %.1f [sta::worst_slack -max -corner WC]]"
puts $out "tns [format %.1f [sta::total_negative_slack -max -corner WC]]"

section $out "HOLD BC"
puts $out "worst_slack [format %.1f [sta::worst_slack -min -corner BC]]"

# WORST PATHS
# Bits of one bus share a path, so only the worst path of each pair of start and end buses is listed.
section $out "WORST PATHS WC"
puts $out [format "%10s %4s  %s" slack lvls "start -> end"]
set seen [dict create]
foreach path [find_timing_paths -path_delay max -corner WC -group_path_count 5000 \
                -endpoint_path_count 1 -unique_paths_to_endpoint] {
  set key [regsub -all {\[[0-9]+\]|\$_.*$|/[A-Z]+$} \
             "[get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]" ""]
  if {![dict exists $seen $key]} {
    dict set seen $key 1
    puts $out [path_line $path]
    if {[dict size $seen] == $path_count} {
      break
    }
  }
}

# WORST INTERNAL PATHS
# Port paths rest on the assumed port delays, so paths that start and end inside the design are listed apart.
section $out "WORST INTERNAL PATHS WC"
puts $out [format "%10s %4s  %s" slack lvls "start -> end"]
set seen [dict create]
set launch [concat [all_registers -clock_pins] [get_pins -quiet -hierarchical */rclk] \
              [get_pins -quiet -hierarchical */clk]]
foreach path [find_timing_paths -path_delay max -corner WC -from $launch -group_path_count 5000 \
                -endpoint_path_count 1 -unique_paths_to_endpoint] {
  set end [get_full_name [get_property $path endpoint]]
  if {[string first / $end] < 0} {
    continue
  }
  set key [regsub -all {\[[0-9]+\]|\$_.*$|/[A-Za-z_]+$} \
             "[get_full_name [get_property $path startpoint]] $end" ""]
  if {![dict exists $seen $key]} {
    dict set seen $key 1
    puts $out [path_line $path]
    if {[dict size $seen] == $path_count} {
      break
    }
  }
}

# NAMED PATHS
# Paths that cross a unit boundary without a register, each the worst path through its nets or into its port.
# The drain registers are named, because a pattern under u_lane also matches the flops of its submodules. The
# trained minimum is compared with the written DET_N in ag_regs, and in ag_time where det_next_o is not registered.
section $out "NAMED PATHS WC"
proc named_path { out label args } {
  # A selection that matches nothing makes the search fail, and the path is then reported as none.
  if {[catch {find_timing_paths -path_delay max -corner WC -group_path_count 1 {*}$args} paths] ||
      [llength $paths] == 0} {
    puts $out "$label none"
  } else {
    puts $out "$label [path_line [lindex $paths 0]]"
  }
}
set named [dict create \
  lane_drain_mode [list -through [get_nets lane_mode*] -to [get_pins {u_lane/drain_q*/D u_lane/quiet_q*/D}]] \
  apb_trained_min [list -from [get_ports pwdata_i*] -to [get_pins {u_regs/det_n_q*/D u_time/det_open_q*/D}]] \
  pick_handshake [list -through [get_nets pick_ready]] \
  pick_loop [list -through [get_nets class_tx_valid*] -through [get_nets pick_ready] \
               -through [get_nets class_tx_ready*]] \
  kept_window [list -through [get_nets det_slot]] \
  m_axis_tvalid [list -to [get_ports m_axis_tvalid_o]]]
dict for {label selection} $named {
  named_path $out $label {*}$selection
}

# WORST PATH PER UNIT
# The netlist is linked flat, and each cell name keeps its instance path, so endpoints are grouped by that
# path to list each unit's worst path.
section $out "WORST PER UNIT WC"
set worst [dict create]
set violations 0
foreach path [find_timing_paths -path_delay max -corner WC -group_path_count 200000 \
                -endpoint_path_count 1 -slack_max 0] {
  incr violations
  set end [get_full_name [get_property $path endpoint]]
  set parts [split $end /]
  set unit [expr {[llength $parts] > 2 ? [join [lrange $parts 0 end-2] /] : "(top)"}]
  set slack [get_property $path slack]
  if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
    dict set worst $unit [list $slack [path_line $path]]
  }
}
puts $out "violating_endpoints $violations"
foreach unit [lsort [dict keys $worst]] {
  puts $out "$unit [lindex [dict get $worst $unit] 1]"
}

section $out "CRITICAL PATH WC"
close $out
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1 >> $report_file

set out [open $report_file a]
section $out "NAMED PATH DETAIL WC"
close $out
dict for {label selection} $named {
  set out [open $report_file a]
  puts $out "\n--- $label"
  close $out
  report_checks -path_delay max -corner WC {*}$selection -fields {fanout cap slew} -digits 1 >> $report_file
}

set out [open $report_file a]
section $out "END"
close $out
puts "Timing report written to $report_file"
