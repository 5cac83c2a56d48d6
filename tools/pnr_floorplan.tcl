# Runs before and after the floorplan's timing repair, as the flow's
# PRE_FLOORPLAN_TCL and POST_FLOORPLAN_TCL hooks.
set reset_ports [get_ports -quiet {i_rst_n i_presetn}]

if {![info exists ::pnr_floorplan_started]} {
  set ::pnr_floorplan_started 1

  # Repairs only size and buffer, and keep each reset gate, so that the
  # routed netlist stays close to the synthesized one and quick to prove. The
  # setting is stored in the design and holds for every later step.
  set_opt_config -keep_logic 1 -keep_reset_gates 1

  # The resets reach their registers unbuffered until placement repairs them,
  # so the floorplan's repair times data paths only.
  if {[llength $reset_ports] > 0} {
    set_false_path -from $reset_ports
    puts "Reset paths left out of timing until placement"
  }
} else {
  if {[llength $reset_ports] > 0} {
    unset_path_exceptions -from $reset_ports
    puts "Reset paths timed again"
  }
}
