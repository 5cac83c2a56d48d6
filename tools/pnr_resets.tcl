# The resets reach their registers unbuffered until placement repairs them, so
# the floorplan's repair times data paths only. This hook runs before that
# repair to cut the paths from the reset ports and again after it to restore
# them, before the floorplan's constraints are written.
set reset_ports [get_ports -quiet {i_rst_n i_presetn}]
if {[llength $reset_ports] > 0} {
  if {[info exists ::pnr_resets_cut]} {
    unset_path_exceptions -from $reset_ports
    unset ::pnr_resets_cut
    puts "Reset paths timed again"
  } else {
    set_false_path -from $reset_ports
    set ::pnr_resets_cut 1
    puts "Reset paths left out of timing until placement"
  }
}
