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
close $handle

# WORST PATHS IN FULL
set handle [open $paths_file w]
close $handle
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count $worst_count -format end >> $paths_file
  report_checks -corner $corner -path_delay max -fields {fanout cap slew} >> $paths_file
  report_checks -corner $corner -path_delay min -group_path_count 5 -format end >> $paths_file
}
puts "timing summary in $summary_file, paths in $paths_file"
