# Post-route checks: routing, router DRC, and setup and hold at every corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/signoff.rpt w]
set failures 0

# Routing
set routed [design_is_routed]
puts $report "routed $routed"
if {!$routed} {
  incr failures
}

# The router writes one block per violation into its DRC report
set drc_count 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file r]
  foreach line [split [read $handle] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr drc_count
    }
  }
  close $handle
} else {
  puts $report "missing $drc_file"
  incr failures
}
puts $report "drc_violations $drc_count"
if {$drc_count > 0} {
  incr failures
}

# Timing at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup_ps %.1f hold_ps %.1f" $corner $setup $hold]
  if {$setup < 0 || $hold < 0} {
    incr failures
  }
}
report_checks -path_delay max -group_path_count 5 -format full > $::env(REPORTS_DIR)/signoff_setup.rpt
report_checks -path_delay min -group_path_count 5 -format full > $::env(REPORTS_DIR)/signoff_hold.rpt

puts $report "failures $failures"
close $report
if {$failures > 0} {
  puts "signoff: $failures checks failed, see $::env(REPORTS_DIR)/signoff.rpt"
  exit 1
}
puts "signoff: routed, no router DRC violation, no negative slack"
