// LLID ownership scoreboard of the bat_disc bench, kept from the unit's ports.
module tb_disc_owner
  import bat_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_sweep_busy,
    input  longint                 i_now64,
    input  int                     i_jump_tq,
    input  tq_t                    i_onu_timeout,
    input  tq_t                    i_horizon,
    input  logic      [LLID_N-1:0] i_llid_active,
    input  logic                   i_reg_valid,
    input  logic                   i_reg_ready,
    input  reg_desc_t              i_reg,
    input  logic                   i_host_valid,
    input  host_req_t              i_host,
    input  logic                   i_host_ack,
    input  logic      [      31:0] i_host_rdata,
    output int                     o_errors,
    output int                     o_owed,         // REGISTERs handed out or owed and not yet taken
    output int                     o_handouts,
    output int                     o_releases
);

  localparam longint QUAR_EXTRA_TQ = 6400;
  localparam longint TIMEOUT_MAX_TQ = (longint'(1) << 27) - (longint'(1) << 14);
  localparam int HISTORY = 8;  // cycles of configuration kept for the quarantine bound
  localparam logic [1:0] SEL_STATE = 2'd3;

  typedef enum logic [1:0] {
    OWN_FREE,
    OWN_LINK,
    OWN_QUAR
  } own_e;

  typedef struct {
    llid_t  llid;
    int     tenure;
    longint cycle;
  } owed_t;

  own_e own[LLID_N];
  int tenure[LLID_N];
  longint dereg_cycle[LLID_N];
  longint dereg_tq[LLID_N];
  longint quar_tq[LLID_N];
  logic [47:0] reg_mac[LLID_N];
  int reg_mac_tenure[LLID_N];
  owed_t owed_reg[$];  // register REGISTERs in handout order
  owed_t owed_dereg[$];  // deregister REGISTERs in deregistration order
  logic [LLID_N-1:0] active_prev;
  longint timeout_hist[HISTORY];
  longint horizon_hist[HISTORY];
  longint cycle;
  logic read_open;
  longint read_start;
  llid_t read_llid;

  task automatic fail(input string msg);
    o_errors++;
    $display("ERROR tb_disc_owner: %s (cycle %0d, TQ %0d)", msg, cycle, i_now64);
  endtask

  function automatic int dereg_index(input llid_t llid);
    foreach (owed_dereg[i])
    if (owed_dereg[i].llid == llid && owed_dereg[i].tenure == tenure[llid]) return i;
    return -1;
  endfunction

  // RELEASE CHECK
  // The deregister REGISTERs are built in deregistration order, and the
  // REGISTER FIFO holds REG_FIFO_DEPTH of them. A register REGISTER handed out
  // before the deregistration sits ahead of the build as well. When these
  // reach the depth, the LLID's own REGISTER cannot have been queued yet.
  // Handouts less than one slot rotation before the deregistration are not
  // counted, because their REGISTER may be pushed a few cycles late.
  task automatic check_release(input llid_t llid, input string how);
    int index;
    int ahead;
    index = dereg_index(llid);
    if (index >= 0) begin
      ahead = index;
      foreach (owed_reg[i]) if (owed_reg[i].cycle + 4 <= dereg_cycle[llid]) ahead++;
      if (ahead >= REG_FIFO_DEPTH)
        fail($sformatf(
             "LLID %0d %s before its deregister REGISTER was queued (%0d REGISTERs owed ahead)",
             llid,
             how,
             ahead
             ));
    end
    if (i_now64 < dereg_tq[llid] + quar_tq[llid] - 4 * (longint'(i_jump_tq) + 1) - 4)
      fail($sformatf(
           "LLID %0d %s %0d TQ after its deregistration, quarantine is %0d TQ",
           llid,
           how,
           i_now64 - dereg_tq[llid],
           quar_tq[llid]
           ));
    o_releases++;
  endtask

  function automatic longint history_min(input longint values[HISTORY]);
    longint least = values[0];
    foreach (values[i]) if (values[i] < least) least = values[i];
    return least;
  endfunction

  always @(posedge i_clk) begin
    longint timeout;
    longint horizon_least;
    longint timeout_least;
    owed_t  entry;
    cycle++;

    if (!i_rst_n) begin
      foreach (own[l]) begin
        own[l] = OWN_FREE;
        tenure[l] = 0;
        reg_mac_tenure[l] = -1;
      end
      owed_reg.delete();
      owed_dereg.delete();
      active_prev = '0;
      read_open   = 1'b0;
    end else begin
      timeout = longint'(i_onu_timeout) > TIMEOUT_MAX_TQ ? TIMEOUT_MAX_TQ : longint'(i_onu_timeout);
      for (int i = HISTORY - 1; i > 0; i--) begin
        timeout_hist[i] = timeout_hist[i-1];
        horizon_hist[i] = horizon_hist[i-1];
      end
      timeout_hist[0] = timeout;
      horizon_hist[0] = longint'(i_horizon);

      // LINK STATE EDGES
      for (int l = 0; l < LLID_N; l++) begin
        if (active_prev[l] && !i_llid_active[l]) begin
          if (own[l] != OWN_LINK) fail($sformatf("LLID %0d deregistered while not owned", l));
          own[l] = OWN_QUAR;
          dereg_cycle[l] = cycle;
          dereg_tq[l] = i_now64;
          horizon_least = history_min(horizon_hist);
          timeout_least = history_min(timeout_hist);
          quar_tq[l] = QUAR_EXTRA_TQ + (horizon_least > timeout_least ? horizon_least : timeout_least);
          owed_dereg.push_back('{llid: llid_t'(l), tenure: tenure[l], cycle: cycle});
        end else if (!active_prev[l] && i_llid_active[l]) begin
          if (i_sweep_busy) fail($sformatf("LLID %0d handed out during the sweep", l));
          if (own[l] == OWN_QUAR) check_release(llid_t'(l), "handed out again");
          own[l] = OWN_LINK;
          tenure[l]++;
          owed_reg.push_back('{llid: llid_t'(l), tenure: tenure[l], cycle: cycle});
          o_handouts++;
        end
      end
      active_prev = i_llid_active;

      // REGISTERS TAKEN
      if (i_reg_valid && i_reg_ready) begin
        if (i_reg.flags == REG_FLAG_REGISTER) begin
          if (owed_reg.size() == 0 || owed_reg[0].llid != i_reg.llid) begin
            fail($sformatf("REGISTER for LLID %0d, which was not handed out", i_reg.llid));
          end else begin
            entry = owed_reg.pop_front();
            foreach (owed_dereg[i])
            if (owed_dereg[i].llid == entry.llid && owed_dereg[i].tenure < entry.tenure)
              fail($sformatf(
                   "REGISTER hands out LLID %0d ahead of its deregister REGISTER", entry.llid));
            reg_mac[entry.llid] = i_reg.mac;
            reg_mac_tenure[entry.llid] = entry.tenure;
          end
        end else if (i_reg.flags == REG_FLAG_DEREGISTER) begin
          if (owed_dereg.size() == 0 || owed_dereg[0].llid != i_reg.llid) begin
            fail($sformatf(
                 "deregister REGISTER for LLID %0d, expected %s",
                 i_reg.llid,
                 owed_dereg.size() == 0 ? "none" : $sformatf(
                     "LLID %0d", owed_dereg[0].llid
                 )
                 ));
          end else begin
            entry = owed_dereg.pop_front();
            if (reg_mac_tenure[entry.llid] != entry.tenure || reg_mac[entry.llid] != i_reg.mac)
              fail($sformatf(
                   "deregister REGISTER for LLID %0d carries MAC %h, not its owner's",
                   entry.llid,
                   i_reg.mac
                   ));
          end
        end else if (i_reg.flags != REG_FLAG_DENY) begin
          fail($sformatf("REGISTER with flags %0h", i_reg.flags));
        end
      end

      // LLID_STATE READS
      if (i_host_valid && !i_host.write && i_host.sel == SEL_STATE && !read_open) begin
        read_open  = 1'b1;
        read_start = cycle;
        read_llid  = i_host.llid;
      end
      if (i_host_ack && read_open) begin
        read_open = 1'b0;
        if (i_host_rdata[1:0] == 2'd0 && own[read_llid] == OWN_QUAR
            && dereg_cycle[read_llid] < read_start) begin
          check_release(read_llid, "read FREE");
          own[read_llid] = OWN_FREE;
        end
      end
    end
    o_owed = owed_reg.size() + owed_dereg.size();
  end

  initial begin
    o_errors = 0;
    o_owed = 0;
    o_handouts = 0;
    o_releases = 0;
    cycle = 0;
    read_open = 1'b0;
    active_prev = '0;
    foreach (timeout_hist[i]) begin
      timeout_hist[i] = 0;
      horizon_hist[i] = 0;
    end
  end

endmodule
