source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

set summary_file $::env(REPORTS_DIR)/dhk_synth_timing.rpt
set paths_file $::env(REPORTS_DIR)/dhk_synth_paths.rpt
set design $::env(DESIGN_NAME)
set worst_count 10

# Unit of a pin: the first instance below the top, "port" for a top-level port, or the
# design name for a flop of the top module itself.
proc unit_of {pin} {
  set name [get_full_name $pin]
  if {[string first / $name] < 0} {
    return port
  }
  set instance [string range $name 0 [expr {[string last / $name] - 1}]]
  if {[regexp {^([^./]+)[./]} $instance -> unit]} {
    return $unit
  }
  return $::design
}

# Kind of a reset endpoint: a top-level port, the test enable of a clock gate, or other.
proc reset_kind {pin} {
  set name [get_full_name $pin]
  if {[string first / $name] < 0} {
    return port
  }
  if {[string match */SE $name] && [string match ICG* [get_property [get_cells -of_objects $pin] ref_name]]} {
    return gate
  }
  return other
}

# SUMMARY
# One keyword per line, so syn/synth_report.py can refuse anything it does not recognise.
set handle [open $summary_file w]
foreach corner $::env(CORNERS) {
  puts $handle [format "corner %s setup_wns %.1f setup_tns %.1f hold_wns %.1f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner]]
}

# SETUP BY UNIT
# Every endpoint once, at its worst path, sorted by slack, so the first path seen in a unit
# is its worst.
set corner $::env(CORNER)
set ends [find_timing_paths -corner $corner -path_delay max -sort_by_slack \
  -group_path_count 10000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
set units [dict create]
set rank 0
foreach end $ends {
  set slack [get_property $end slack]
  set start_pin [get_property $end startpoint]
  set end_pin [get_property $end endpoint]
  set unit [unit_of $end_pin]
  if {$rank < $worst_count} {
    puts $handle [format "path %s %.1f %s %s %s %s" $corner $slack [unit_of $start_pin] $unit \
      [get_full_name $start_pin] [get_full_name $end_pin]]
  }
  incr rank
  if {![dict exists $units $unit]} {
    dict set units $unit [list $slack 0 0 [get_full_name $start_pin] [get_full_name $end_pin]]
  }
  lassign [dict get $units $unit] worst endpoints failing start finish
  dict set units $unit [list $worst [incr endpoints] [expr {$failing + ($slack < 0)}] $start $finish]
}
dict for {unit figures} $units {
  lassign $figures worst endpoints failing start finish
  puts $handle [format "unit %s %s %.1f %d %d %s %s" $corner $unit $worst $endpoints $failing \
    $start $finish]
}
puts $handle "endpoints $corner $rank"

# CLOCKING
# A register that no clock reaches would be missing from every figure above.
puts $handle [format "registers %d %d" [llength [all_registers]] \
  [llength [all_registers -clock [all_clocks]]]]
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints
foreach line [split [sta::redirect_string_end] "\n"] {
  if {[regexp {^\s+(\S+)$} $line -> pin]} {
    puts $handle "unconstrained $pin"
  }
}

# RESET PATHS
# The SDC cuts i_rst_n into registers and macros before placement. Every clock-gate test
# enable and output port in its fanout must still have a timed path at each corner, and
# the fanout is traced without the exceptions so that a cut reaching too far shows.
set reset [get_ports -quiet i_rst_n]
set fanout [dict create gate 0 port 0 other 0]
if {[llength $reset] > 0} {
  foreach pin [get_fanout -from $reset -endpoints_only -flat] {
    dict incr fanout [reset_kind $pin]
  }
}
puts $handle [format "reset_fanout %d %d" [dict get $fanout gate] [dict get $fanout port]]
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set ends {}
    if {[llength $reset] > 0} {
      set ends [find_timing_paths -from $reset -corner $corner -path_delay $check -sort_by_slack \
        -group_path_count 10000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
    }
    set kinds [dict create gate 0 port 0 other 0]
    foreach end $ends {
      dict incr kinds [reset_kind [get_property $end endpoint]]
    }
    if {[llength $ends] > 0} {
      set first [lindex $ends 0]
      set worst [format %.1f [get_property $first slack]]
      set finish [get_full_name [get_property $first endpoint]]
    } else {
      set worst none
      set finish none
    }
    puts $handle [format "reset %s %s %s %d %d %d %s" $corner $check $worst [dict get $kinds gate] \
      [dict get $kinds port] [dict get $kinds other] $finish]
  }
}
close $handle

# WORST PATHS IN FULL
set handle [open $paths_file w]
close $handle
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count $worst_count -format end >> $paths_file
  report_checks -corner $corner -path_delay max -fields {fanout cap slew} >> $paths_file
  report_checks -corner $corner -path_delay min -group_path_count 5 -format end >> $paths_file
  if {[llength $reset] > 0} {
    report_checks -corner $corner -path_delay min_max -from $reset -fields {fanout cap slew} >> $paths_file
  }
}
puts "timing summary in $summary_file, paths in $paths_file"
