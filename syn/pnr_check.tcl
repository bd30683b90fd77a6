source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef

set report $::env(REPORTS_DIR)/dhk_pnr_check.rpt
set handle [open $report w]
set failures 0

proc note {handle text} {
  puts $text
  puts $handle $text
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
note $handle "unrouted nets: $unrouted"
if {$unrouted > 0} {
  incr failures
}

# The router writes its final violation count to the metrics of its stage and lists every
# violation in its report. Both must be there and agree.
set drc_metric missing
set metrics $::env(LOG_DIR)/5_2_route.json
if {[file exists $metrics]} {
  set metrics_handle [open $metrics r]
  regexp {"detailedroute__route__drc_errors":\s*(\d+)} [read $metrics_handle] -> drc_metric
  close $metrics_handle
}
set drc_listed missing
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set drc_handle [open $drc_report r]
  set drc_listed [regexp -all -line {^\s*violation type:} [read $drc_handle]]
  close $drc_handle
}
note $handle "router DRC violations: $drc_metric in the metrics, $drc_listed in $drc_report"
if {$drc_metric ne "0" || $drc_listed ne "0"} {
  incr failures
}

# TIMING
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold_tns [total_negative_slack -min -corner $corner]
  note $handle [format "%s setup WNS %.1f ps TNS %.1f ps, hold WNS %.1f ps TNS %.1f ps" \
    $corner $setup $setup_tns $hold $hold_tns]
  if {$setup < 0 || $hold < 0} {
    incr failures
  }
}

# PORT DELAYS
# Every data port must carry its own minimum and maximum delay. STA does not list an output
# without an output delay, so the delays are read per port bit from the SDC that the flow
# wrote, where a line without -min or -max sets both.
set delays [dict create]
set clock_ports {}
set sdc_handle [open $::env(RESULTS_DIR)/6_final.sdc r]
foreach line [split [read $sdc_handle] "\n"] {
  if {![regexp {\[get_ports \{([^\}]*)\}\]} $line -> names]
    && ![regexp {\[get_ports ([^\]\[\s]+)\]} $line -> names]} {
    continue
  }
  if {[string match "create_clock *" $line]} {
    lappend clock_ports {*}$names
    continue
  }
  if {![regexp {^set_(input|output)_delay } $line -> direction]} {
    continue
  }
  set bounds [regexp -all -inline -- {-min|-max} $line]
  if {$bounds eq {}} {
    set bounds {-min -max}
  }
  foreach name $names {
    foreach bound $bounds {
      dict set delays "$direction $name $bound" 1
    }
  }
}
close $sdc_handle

set ports 0
set missing 0
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if {[$bterm getSigType] in {POWER GROUND} || $name in $clock_ports} {
    continue
  }
  set direction [expr {[$bterm getIoType] eq "INPUT" ? "input" : "output"}]
  incr ports
  foreach bound {-min -max} {
    if {![dict exists $delays "$direction $name $bound"]} {
      incr missing
    }
  }
}
note $handle "port bits: $ports, minimum or maximum delays missing: $missing"
if {$ports == 0 || $missing > 0} {
  incr failures
}

# An input without a delay, an unclocked register or an endpoint without a required time
sta::redirect_string_begin
check_setup -verbose -no_input_delay -unconstrained_endpoints -no_clock
set unconstrained [regexp -all -line {^\s+\S+$} [sta::redirect_string_end]]
note $handle "unconstrained inputs, registers and endpoints: $unconstrained"
if {$unconstrained > 0} {
  incr failures
}

# WORST PATHS
# The summary handle is closed first, so the paths are appended after it.
close $handle
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -fields {fanout cap slew} >> $report
  report_checks -corner $corner -path_delay min >> $report
}
report_design_area >> $report

if {$failures > 0} {
  puts "PNR CHECK FAIL: $failures of the checks failed, see $report"
  exit 1
}
puts "PNR CHECK PASS: see $report"
