set reports $::env(REPORTS_DIR)
set report [open $reports/block_timing.rpt w]
set path_count 10

proc fault {text} {
  puts $::report "fault $text"
  puts stderr "block timing: $text"
}

# LIBRARIES
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# NETLISTS
# BLOCK_UNITS holds a module, its routed netlist and its parasitics for each
# unit. The top's own netlist instantiates the units as black boxes.
set unit_spef [dict create]
foreach {module netlist spef} $::env(BLOCK_UNITS) {
  read_verilog $netlist
  dict set unit_spef $module $spef
}
read_verilog $::env(BLOCK_NETLIST)
if {![link_design -no_black_boxes $::env(DESIGN_NAME)]} {
  fault "a module or cell of the design is missing"
  close $report
  exit 1
}

# UNITS AND PARASITICS
# Every unit must appear exactly once in the top, with its cells below it.
set instances {}
set seen [dict create]
foreach cell [get_cells *] {
  set module [get_property $cell ref_name]
  if {![dict exists $unit_spef $module]} {
    continue
  }
  set instance [get_full_name $cell]
  set leaves [llength [get_cells -quiet $instance/*]]
  puts $report "unit $instance $module $leaves"
  dict incr seen $module
  if {$leaves == 0} {
    fault "$instance ($module) has no cells"
    continue
  }
  lappend instances $instance
  read_spef -path $instance [dict get $unit_spef $module]
}
dict for {module spef} $unit_spef {
  if {![dict exists $seen $module] || [dict get $seen $module] != 1} {
    fault "$module is not instantiated exactly once"
  }
}
report_parasitic_annotation -report_unannotated > $reports/unannotated.rpt

# CONSTRAINTS
# The top has no layout, so i_clk reaches the clock pin of every unit at the
# same time and the wires between units have no parasitics. A unit holds its
# outputs until -out_min after the edge at its clock pin and lets its inputs
# change from in_min on, so a path between two units keeps the difference for
# skew between their clock pins. Only paths between units get it.
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
set top_skew [expr {-$out_min - $in_min}]
set sdc_file [open $::env(SDC_FILE)]
set sdc_text [read $sdc_file]
close $sdc_file
# The uncertainties are plain numbers in the SDC, so they are taken from its text.
set uncertainty [dict create]
foreach side {setup hold} {
  if {![regexp "set_clock_uncertainty -$side (\[0-9.\]+)" $sdc_text -> value]} {
    fault "no $side uncertainty in $::env(SDC_FILE)"
    set value 0
  }
  dict set uncertainty $side $value
}

proc add_uncertainty {paths extra} {
  foreach side {setup hold} {
    set value [expr {[dict get $::uncertainty $side] + $extra}]
    set_clock_uncertainty -$side $value [all_clocks]
    puts $::report [format "uncertainty %s %s %.3f" $paths $side $value]
  }
}

# PINS BETWEEN UNITS
# A path between units leaves a unit by an output pin and enters one by an
# input pin. The clock pins carry no data.
set unit_outputs {}
set unit_inputs {}
foreach instance $instances {
  foreach pin [get_pins $instance/*] {
    set direction [get_property $pin direction]
    if {$direction eq "output"} {
      lappend unit_outputs $pin
    } elseif {$direction eq "input" && [get_property $pin name] ne "i_clk"} {
      lappend unit_inputs $pin
    }
  }
}

# SLACK BY CORNER
proc path_line {kind end} {
  return [format "path %s %.3f %s %s" $kind [get_property $end slack] \
    [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
}

add_uncertainty block 0
set worst [dict create]
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    dict set worst $side$corner [worst_slack -$delay -corner $corner]
    report_checks -path_delay $delay -corner $corner -format full_clock_expanded \
      -fields {slew cap input_pins} -digits 3 > $reports/block_${side}_$corner.rpt
  }
}

# BETWEEN UNITS
add_uncertainty between $top_skew
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set through [list -through $unit_outputs -through $unit_inputs]
    set ends [find_timing_paths -path_delay $delay -corner $corner {*}$through \
      -group_path_count $path_count -sort_by_slack]
    if {[llength $ends] == 0} {
      fault "no path between units, $side at $corner"
      continue
    }
    set between [get_property [lindex $ends 0] slack]
    set whole [expr {min($between, [dict get $worst $side$corner])}]
    puts $report [format "%s_slack %s %.3f" $side $corner $whole]
    puts $report [format "%s_slack_between %s %.3f" $side $corner $between]

    set failing 0
    foreach end [find_timing_paths -path_delay $delay -corner $corner {*}$through \
        -group_path_count 1000000 -slack_max 0] {
      if {[get_property $end slack] < 0} {
        incr failing
      }
    }
    puts $report "failing_between $side $corner $failing"
    foreach end $ends {
      puts $report [path_line "$side $corner" $end]
    }
    report_checks -path_delay $delay -corner $corner {*}$through -group_path_count 3 \
      -format full_clock_expanded -fields {slew cap input_pins} -digits 3 \
      > $reports/between_${side}_$corner.rpt
  }
}

close $report
