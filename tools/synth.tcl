# ARGUMENTS
foreach {key value} $argv {
  set arg($key) $value
}
foreach key {top list lib lef sdc out} {
  if {![info exists arg($key)]} {
    puts stderr "synth.tcl: no value for $key"
    exit 2
  }
}
foreach {key default} {params {} blackboxes {} resets {} macro_libs {} goal balanced threads 1 endpoints 2000 stages {}} {
  if {![info exists arg($key)]} {
    set arg($key) $default
  }
}
set out $arg(out)

# LIBRARIES
# The standard cells come first because the first library sets the units.
read_liberty $arg(lib)
foreach macro_lib $arg(macro_libs) {
  read_liberty $macro_lib
}
read_lef $arg(lef)

# SOURCES
set files {}
set list_file [open $arg(list)]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend files $line
}
close $list_file

set rtl_options [list -top $arg(top) -define SYNTHESIS]
foreach param $arg(params) {
  lappend rtl_options -parameter $param
}
foreach box $arg(blackboxes) {
  lappend rtl_options -blackbox $box
}
read_rtl {*}$rtl_options {*}$files

# BUILD
set_design_rules -same_polarity
if {$arg(resets) ne ""} {
  set_reset_inputs $arg(resets)
}
set_thread_count $arg(threads)
read_sdc $arg(sdc)
# The stages guide the equivalence check of this netlist.
set build_options [list -goal $arg(goal)]
if {$arg(stages) ne ""} {
  lappend build_options -stages $arg(stages)
}
synthesize {*}$build_options

# REPORTS
# Timing reports use the period of the constraints, because the speed goal
# may free the period.
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt
report_worst_slack -max -as_given > $out/slack.rpt
report_checks -path_count $arg(endpoints) -format end -as_given > $out/endpoints.rpt
report_checks -path_count 20 -as_given > $out/paths.rpt
report_check_types > $out/design_rules.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_self_check > $out/self_check.rpt

write_netlist $out/$arg(top).v
