// Types shared by the register file and its RAM-window engine.
package bat_regs_pkg;

  // Table behind a RAM window, in address order of the first three
  typedef enum logic [2:0] {
    WIN_CFG    = 3'd0,  // LLID_CFG, held here
    WIN_REPORT = 3'd1,  // LLID_REPORT, held here
    WIN_GRANT  = 3'd2,  // RTT, in the grant unit
    WIN_DISC   = 3'd3,  // ONU_MAC_LO/HI, LAST_SEEN, LLID_STATE, in the discovery unit
    WIN_STATS  = 3'd4   // MIB, in the statistics unit
  } win_target_e;

endpackage
