# Sign-off figures of a routed unit, one "name value" line each, for the
# layout check. Runs as the flow's POST_FINAL_REPORT_TCL hook, after the
# parasitics of the routed design are read.
set signoff_path $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_path w]

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  puts $signoff "setup_slack $corner [format %.3f [worst_slack -max -corner $corner]]"
  puts $signoff "hold_slack $corner [format %.3f [worst_slack -min -corner $corner]]"
}

# WIRING
# A signal net with two or more pins and no wire is unrouted. check_wiring
# counts opens and dead ends of the wires that exist.
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "signal_nets $signal_nets"
puts $signoff "unrouted_nets $unrouted"
puts $signoff "wiring_faults [check_wiring]"

# POWER GRID
# check_power_grid fails a net whose shapes or instance pins, the supplies of
# the SRAM macros among them, do not all join.
set grid_faults 0
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} connected] || !$connected} {
    incr grid_faults
  }
}
puts $signoff "power_grid_faults $grid_faults"

close $signoff
puts "Sign-off figures in $signoff_path"
