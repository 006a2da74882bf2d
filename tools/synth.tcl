# Synthesis script, driven by the SYNTH_* variables of flow.mk

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_DIR]
set filelist [setting SYNTH_FILELIST]
if {$top eq "" || $out eq "" || $filelist eq ""} {
  puts stderr "synth.tcl: SYNTH_TOP, SYNTH_DIR and SYNTH_FILELIST must be set"
  exit 1
}
file mkdir $out

# Libraries, standard cells first
set_thread_count [setting SYNTH_THREADS 1]
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
foreach pattern [setting SYNTH_DONT_USE] {
  set_dont_use $pattern
}

# Sources
set sources {}
set handle [open $filelist r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  lappend sources $line
}
close $handle

set read_options {}
foreach param [setting SYNTH_PARAMS] {
  lappend read_options -parameter $param
}
read_rtl -top $top -ignore_assertions {*}$read_options {*}$sources

# Design rules and memory limit
set_design_rules -same_polarity -no_loops
set_memory_limit [setting SYNTH_MEM_MAX_BITS 4096]

# Units kept apart, for area by unit
set keep_modules [setting SYNTH_KEEP_MODULES]
if {$keep_modules ne ""} {
  set_keep_hierarchy {*}$keep_modules
}

link_design $top
read_sdc [setting SYNTH_SDC]

# Nets kept by name for the gate-level testbench
set keep_nets [setting SYNTH_KEEP_NETS]
if {$keep_nets ne ""} {
  set_dont_touch [get_nets $keep_nets]
}

# Build
set stages [setting SYNTH_STAGES]
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

# Reports at the period of the constraints
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.rpt
report_worst_slack -max -as_given > $out/wns.rpt
report_tns -max -as_given > $out/tns.rpt
report_checks -group_path_count 100000 -slack_max 0 -format end -as_given > $out/violators.rpt
report_checks -group_path_count 40 -as_given > $out/paths.rpt
report_checks -from [all_inputs] -to [all_outputs] -group_path_count 100000 -format end \
  -as_given > $out/port_paths.rpt
report_estimate -path_count 4 > $out/estimate.rpt
write_register_record -flat $out/registers.txt

if {$keep_modules ne ""} {
  write_netlist -flat -paths $out/$top.v
} else {
  write_netlist -flat $out/$top.v
}
