// Test of bat_grant against a 64-bit time model and a cycle model of GATE grouping.
module tb_grant;
  import bat_pkg::*;
  import bat_dba_pkg::*;

  localparam int MAX_PLACED = 1 << 16;
  localparam int GROUP_WAIT = 8;
  localparam int HOLD_HOST = 24;  // longest host group, cycles
  localparam int HOLD_PORT = 3;  // longest allocator or discovery group
  localparam int LIST_DEPTH = WIN_LIST_DEPTH;
  localparam longint DRAIN_TQ = 200;
  localparam longint DISC_SPAN_TQ = 12512;
  localparam int HOST_ACK_MAX = 6;

  typedef enum int {
    SRC_DISC,
    SRC_DBA,
    SRC_HOST
  } src_e;

  typedef struct {
    src_e       src;
    grant_req_t req;
    longint     now64;
    int         rtt;
    longint     cycle;
    cfg_t       cfg;      // configuration of the cycle before it was taken
    cfg_t       cfg_now;  // configuration of the cycle after, which GATE_LEAD and LEAD come from
    bit         joins;    // joined the open GATE group
    int         group;    // GATE group number in the model
    int         waited;   // cycles offered before it was taken
    int         blocked;  // of those, cycles held by another source's group
  } accepted_t;

  // CLOCK, RESET, TIME
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic sweep_busy;
  llid_t sweep_addr;
  cfg_t cfg;
  time_t now;
  longint now64;
  longint cycle;
  longint jump_tq;
  int errors;
  int gates_by_count[GATE_GRANTS_MAX+1];
  int windows_checked;
  int windows_cancelled;
  int host_reads;
  int packed_pairs;  // windows placed exactly at the previous end plus gap
  int rule_pairs;  // window pairs checked against the tolerance, decoder and reset rules
  int codeword_checks;  // codewords checked against the one two places before
  longint codeword_space_min;  // nearest such pair, fifths of a TQ
  int split_gates;  // GATEs holding both halves of an allocator split
  int split_alone;  // GATEs of a first half whose second was withdrawn
  int max_blocked[3];

  // PRNG
  logic [63:0] rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rnd_range(int unsigned lo, int unsigned hi);
    return lo + rnd() % (hi - lo + 1);
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR tb_grant: %s (cycle %0d)", msg, cycle);
  endtask

  // Gap after a window, written from the interface specification
  function automatic longint rule_gap(input cfg_t c);
    longint gap;
    longint shortfall;
    longint tol_pair;
    longint reset_clear;
    gap = longint'(c.laser_off) + longint'(c.guard);
    shortfall = longint'(c.win_tol) + 4 - longint'(c.laser_on) - longint'(c.sync_time);
    tol_pair = 2 * longint'(c.win_tol);
    reset_clear = longint'(c.rx_reset_lead) + longint'(c.win_tol) + 7;
    if (shortfall > gap) gap = shortfall;
    if (tol_pair > gap) gap = tol_pair;
    if (reset_clear > gap) gap = reset_clear;
    return gap;
  endfunction

  // First cycle start at or after time x, both in fifths of a TQ, on a cycle
  // grid whose starts are phase modulo 4
  function automatic longint grid_from(input longint x, input int phase);
    return x + ((longint'(phase) - x) % 4 + 4) % 4;
  endfunction

  // The receiver reset rule of the interface specification, on each of the
  // four phases of the cycle grid. A burst in the previous window ends at the
  // latest in the first cycle past its end plus WIN_TOL (a cut burst; an end
  // delimiter ends no later) and holds the reset to the 7th cycle after it.
  // The next window's pulse comes due in the first cycle that reaches its
  // start less RX_RESET_LEAD, and must come after that hold.
  function automatic bit reset_after_hold(input longint prev_stop, input longint start,
                                          input cfg_t c);
    longint limit;
    longint due_time;
    longint last_held;
    limit = 5 * (prev_stop + longint'(c.win_tol));
    due_time = 5 * (start - longint'(c.rx_reset_lead));
    for (int phase = 0; phase < 4; phase++) begin
      last_held = grid_from(limit + 1, phase) + 7 * 4;
      if (grid_from(due_time, phase) <= last_held) return 1'b0;
    end
    return 1'b1;
  endfunction

  // DUT
  logic disc_valid, disc_ready, dba_valid, dba_ready, host_valid, host_ready;
  grant_req_t disc_req, dba_req, host_req;
  logic dbaq_valid;
  grant_req_t dbaq_req;
  logic place_valid;
  grant_place_t place;
  tq_t horizon;
  logic rtt_wr_valid;
  rtt_wr_t rtt_wr;
  logic gate_valid, gate_ready, gate_done_valid;
  gate_desc_t gate;
  gate_done_t gate_done;
  logic win_valid, win_pop;
  win_t win;
  logic hwin_valid, hwin_ack;
  logic win_open, place_hold, sched_busy;
  host_req_t hwin;
  logic [31:0] hwin_rdata;
  evt_vec_t evt;

  // The allocator port is driven by a queue, or in the split cases by the
  // allocator's own issue stage
  bit use_issue;
  logic issue_valid;
  dba_grant_t issue_grant;
  logic [CAP_W-1:0] issue_og;
  logic [LLID_N-1:0] registered;
  logic issue_req_valid;
  grant_req_t issue_req;
  logic [$clog2(8+1)-1:0] issue_level;
  logic issue_idle;

  bat_dba_issue u_issue (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_grant_valid    (issue_valid),
      .i_grant          (issue_grant),
      .i_grant_rate_1g  (1'b0),
      .o_level          (issue_level),
      .i_og             (issue_og),
      .i_og_1g          ('0),
      .i_llid_registered(registered),
      .o_req_valid      (issue_req_valid),
      .o_req            (issue_req),
      .i_req_ready      (use_issue && dba_ready),
      .o_idle           (issue_idle)
  );

  assign dba_valid = use_issue ? issue_req_valid : dbaq_valid;
  assign dba_req   = use_issue ? issue_req : dbaq_req;

  bat_grant u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_llid_rate_1g   ('0),
      .i_now            (now),
      .i_sweep_busy     (sweep_busy),
      .i_sweep_addr     (sweep_addr),
      .i_disc_valid     (disc_valid),
      .i_disc_req       (disc_req),
      .o_disc_ready     (disc_ready),
      .i_dba_valid      (dba_valid),
      .i_dba_req        (dba_req),
      .o_dba_ready      (dba_ready),
      .i_host_valid     (host_valid),
      .i_host_req       (host_req),
      .o_host_ready     (host_ready),
      .o_place_valid    (place_valid),
      .o_place          (place),
      .o_horizon        (horizon),
      .i_rtt_wr_valid   (rtt_wr_valid),
      .i_rtt_wr         (rtt_wr),
      .o_gate_valid     (gate_valid),
      .o_gate           (gate),
      .i_gate_ready     (gate_ready),
      .i_gate_done_valid(gate_done_valid),
      .i_gate_done      (gate_done),
      .o_win_valid      (win_valid),
      .o_win            (win),
      .i_win_pop        (win_pop),
      .i_win_open       (win_open),
      .i_place_hold     (place_hold),
      .o_sched_busy     (sched_busy),
      .i_hwin_valid     (hwin_valid),
      .i_hwin           (hwin),
      .o_hwin_ack       (hwin_ack),
      .o_hwin_rdata     (hwin_rdata),
      .o_evt            (evt)
  );

  // MODEL STATE
  accepted_t acc[MAX_PLACED];
  int acc_n;
  int rtt_table[LLID_N];
  longint next_free64;
  bit have_prev;
  longint prev_stop64;
  longint prev_gap;
  cfg_t prev_cfg;
  // Latest possible starts of the newest two codewords of the windows placed
  // with the current configuration, fifths of a TQ
  bit codeword_last_valid;
  bit codeword_second_valid;
  longint codeword_last;
  longint codeword_second;
  int pop_k;
  int gate_k;  // first placement of the next GATE
  int gate_serial;
  longint gate_start[MAX_PLACED];
  bit gate_taken[MAX_PLACED];
  bit gate_cancel[MAX_PLACED];
  bit done_sent[MAX_PLACED];
  int place_k;
  longint place_start[MAX_PLACED];
  longint place_stop[MAX_PLACED];
  bit place_seen[MAX_PLACED];

  // STIMULUS CONTROLS
  int traffic_pct;  // chance per cycle of new requests
  int gate_ready_pct;
  int pop_pct;
  int cancel_pct;
  int rtt_wr_pct;
  int hwin_pct;
  bit pop_hold;
  bit disc_on;

  grant_req_t disc_q[$];
  grant_req_t dba_q[$];
  grant_req_t host_q[$];

  // Pending GATE outcomes, sent a few cycles after each GATE is taken
  typedef struct {
    longint     due;
    gate_done_t done;
    int         first_k;
  } done_pend_t;
  done_pend_t done_q[$];
  int done_first_k;

  function automatic longint near64(input tq_t value, input longint ref64);
    longint diff;
    diff = longint'($signed(value - ref64[31:0]));
    return ref64 + diff;
  endfunction

  // TIME AND SWEEP
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      now        <= '0;
      now64      <= 0;
      sweep_busy <= 1'b1;
      sweep_addr <= '0;
    end else begin
      if (jump_tq != 0) begin
        now.tq <= now.tq + tq_t'(jump_tq);
        now64  <= now64 + jump_tq;
      end else if (now.fifth >= 3'd1) begin
        now.fifth <= now.fifth - 3'd1;
        now.tq    <= now.tq + 1;
        now64     <= now64 + 1;
      end else begin
        now.fifth <= 3'd4;
      end
      if (sweep_busy) begin
        sweep_addr <= sweep_addr + 1'b1;
        if (sweep_addr == 8'hFF) sweep_busy <= 1'b0;
      end
    end
  end

  // REQUEST SOURCES
  task automatic make_group(input src_e src);
    int size;
    llid_t llid;
    grant_req_t r;
    size = int'(rnd_range(1, 6));
    llid = llid_t'(rnd_range(0, 7));
    for (int i = 0; i < size; i++) begin
      r.disc = 1'b0;
      r.llid = llid;
      r.len  = 16'(rnd_range(90, 400));
      // Some groups end without last, so the next request or the wait closes them
      r.last = (i == size - 1) && (rnd() % 4 != 0);
      r.rate_1g = 1'b0;
      if (src == SRC_DBA) dba_q.push_back(r);
      else host_q.push_back(r);
    end
  endtask

  always @(posedge clk) begin
    grant_req_t r;
    if (!rst_n) begin
      disc_q.delete();
      dba_q.delete();
      host_q.delete();
    end else if (!sweep_busy && rnd() % 100 < traffic_pct) begin
      case (rnd() % 4)
        0: begin
          if (disc_on && disc_q.size() < 4) begin
            r.disc = rnd() % 2 == 0;
            r.llid = llid_t'(rnd_range(0, 7));
            r.len  = r.disc ? cfg.disc_len : cfg.ack_len;
            r.last = 1'b1;
            r.rate_1g = 1'b0;
            disc_q.push_back(r);
          end
        end
        1: if (dba_q.size() < 8) make_group(SRC_DBA);
        default: if (host_q.size() < 8) make_group(SRC_HOST);
      endcase
    end
  end

  // Present the queue fronts; a taken request is replaced in the same edge
  always @(posedge clk) begin
    if (!rst_n) begin
      disc_valid <= 1'b0;
      dbaq_valid <= 1'b0;
      host_valid <= 1'b0;
    end else begin
      if (disc_valid && disc_ready) void'(disc_q.pop_front());
      if (dbaq_valid && dba_ready && !use_issue) void'(dba_q.pop_front());
      if (host_valid && host_ready) void'(host_q.pop_front());
      disc_valid <= disc_q.size() != 0;
      dbaq_valid <= dba_q.size() != 0;
      host_valid <= host_q.size() != 0;
      if (disc_q.size() != 0) disc_req <= disc_q[0];
      if (dba_q.size() != 0) dbaq_req <= dba_q[0];
      if (host_q.size() != 0) host_req <= host_q[0];
    end
  end

  // GROUPING MODEL AND ACCEPTANCE RECORD
  // The model follows the grouping rule cycle by cycle: an open group is
  // served alone, a request that joins it is taken at once, and the group
  // closes with last, its fourth grant, a request that cannot join, a cycle
  // without a request (allocator, discovery) or 8 cycles without a join (host).
  bit group_open;
  src_e group_src;
  llid_t group_llid;
  int group_grants;
  longint group_last;
  int group_serial;
  cfg_t cfg_prev;
  int offer_age[3];  // cycles the current request has been offered
  int blocked_total[3];  // of those, cycles held by another source's group
  int blocked_run[3];  // consecutive such cycles, against the bound

  function automatic logic src_valid(input src_e s);
    case (s)
      SRC_DISC: return disc_valid;
      SRC_DBA:  return dba_valid;
      default:  return host_valid;
    endcase
  endfunction

  function automatic grant_req_t src_req(input src_e s);
    case (s)
      SRC_DISC: return disc_req;
      SRC_DBA:  return dba_req;
      default:  return host_req;
    endcase
  endfunction

  function automatic logic src_ready(input src_e s);
    case (s)
      SRC_DISC: return disc_ready;
      SRC_DBA:  return dba_ready;
      default:  return host_ready;
    endcase
  endfunction

  bit took_last;

  always @(posedge clk) begin
    int taken;
    accepted_t a;
    bit fits;
    grant_req_t locked;
    if (took_last && acc_n > 0) acc[acc_n-1].cfg_now = cfg;
    took_last = 1'b0;
    if (!rst_n) begin
      group_open   = 1'b0;
      group_grants = 0;
      for (int s = 0; s < 3; s++) begin
        offer_age[s]     = 0;
        blocked_total[s] = 0;
        blocked_run[s]   = 0;
      end
    end else begin
      taken = int'(disc_ready) + int'(dba_ready) + int'(host_ready);
      if (taken > 1) fail("more than one request taken in a cycle");
      if (disc_ready && !disc_valid || dba_ready && !dba_valid || host_ready && !host_valid)
        fail("ready without valid");

      // Waits of every source in this cycle
      for (int s = 0; s < 3; s++) begin
        if (src_valid(src_e'(s)) && group_open && group_src != src_e'(s)) begin
          blocked_total[s]++;
          blocked_run[s]++;
          if (blocked_run[s] > max_blocked[s]) max_blocked[s] = blocked_run[s];
          if (blocked_run[s] > ((s == SRC_HOST) ? HOLD_PORT : HOLD_HOST))
            fail($sformatf("source %0d held %0d cycles by a GATE group", s, blocked_run[s]));
        end else begin
          blocked_run[s] = 0;
        end
      end

      // An open group: the locked source only, and a joining request at once
      fits = 1'b0;
      if (group_open) begin
        locked = src_req(group_src);
        fits   = src_valid(group_src) && !locked.disc && locked.llid == group_llid;
        for (int s = 0; s < 3; s++)
        if (src_ready(src_e'(s)) && src_e'(s) != group_src)
          fail($sformatf("source %0d taken while a group of source %0d is open", s, group_src));
        if (fits && !src_ready(group_src)) fail("request that joins the open group was not taken");
        if (!fits && src_ready(group_src))
          fail("request that cannot join the open group was taken");
      end else if (taken == 1) begin
        if (dba_ready && disc_valid) fail("allocator taken over discovery");
        if (host_ready && (disc_valid || dba_valid)) fail("host taken over a higher source");
      end

      if (taken == 1) begin
        a.src = disc_ready ? SRC_DISC : dba_ready ? SRC_DBA : SRC_HOST;
        a.req = src_req(a.src);
        a.joins = group_open;
        a.now64 = now64;
        a.rtt = a.req.disc ? 0 : a.joins ? acc[acc_n-1].rtt : rtt_table[a.req.llid];
        a.cycle = cycle;
        a.cfg = cfg_prev;
        a.waited = offer_age[a.src];
        a.blocked = blocked_total[a.src];
        if (!a.joins) group_serial++;
        a.group = group_serial;
        if (rtt_wr_valid && !a.req.disc && !a.joins) fail("placement read taken with an RTT write");
        acc[acc_n] = a;
        acc_n++;
        took_last = 1'b1;
        if (a.joins) begin
          group_grants++;
          if (a.req.last || group_grants == GATE_GRANTS_MAX) group_open = 1'b0;
        end else if (!a.req.disc && !a.req.last) begin
          group_open   = 1'b1;
          group_src    = a.src;
          group_llid   = a.req.llid;
          group_grants = 1;
        end
        group_last = cycle;
      end else if (group_open) begin
        if (!src_valid(group_src)) begin
          if (group_src != SRC_HOST || cycle - group_last >= GROUP_WAIT) group_open = 1'b0;
        end else if (!fits) begin
          group_open = 1'b0;
        end
      end

      for (int s = 0; s < 3; s++) begin
        if (!src_valid(src_e'(s)) || src_ready(src_e'(s))) begin
          offer_age[s]     = 0;
          blocked_total[s] = 0;
        end else begin
          offer_age[s]++;
        end
      end
    end
    cfg_prev = cfg;
  end

  // RTT WRITES AND HOST READS
  // A write to the LLID under a pending read may land before the read, so
  // every value the entry held while the read was pending is accepted.
  int hwin_wait;
  int hwin_ok[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rtt_wr_valid <= 1'b0;
      hwin_valid   <= 1'b0;
      hwin_wait    <= 0;
      hwin_ok.delete();
    end else begin
      if (rtt_wr_valid) begin
        rtt_table[rtt_wr.llid] = int'(rtt_wr.rtt);
        if (hwin_valid && rtt_wr.llid == hwin.llid && hwin.sel == 2'd0)
          hwin_ok.push_back(int'(rtt_wr.rtt));
      end
      rtt_wr_valid <= !sweep_busy && rnd() % 100 < rtt_wr_pct;
      rtt_wr.llid  <= llid_t'(rnd_range(0, 7));
      rtt_wr.rtt   <= 16'(rnd_range(0, 12500));

      if (!hwin_valid && hwin_ack) fail("host window answer with no request");
      if (hwin_valid) begin
        hwin_wait <= hwin_wait + 1;
        if (hwin_ack) begin
          host_reads++;
          if (!(int'(hwin_rdata) inside {hwin_ok}))
            fail($sformatf(
                 "RTT read of LLID %0d gave %0d, expected %0d", hwin.llid, hwin_rdata, hwin_ok[0]));
          hwin_valid <= 1'b0;
        end else if (hwin_wait >= HOST_ACK_MAX - 1) begin
          fail("host window not answered within six cycles");
          hwin_valid <= 1'b0;
        end
      end else if (!sweep_busy && rnd() % 100 < hwin_pct) begin
        hwin_valid <= 1'b1;
        hwin.write <= 1'b0;
        hwin.sel   <= (rnd() % 8 == 0) ? 2'(rnd_range(1, 3)) : 2'd0;
        hwin.llid  <= llid_t'(rnd_range(0, 7));
        hwin.wdata <= '0;
        hwin_wait  <= 0;
        hwin_ok.delete();
      end
    end
  end

  // The table value when the request reaches the port
  always @(posedge clk) begin
    if (rst_n && hwin_valid && hwin_wait == 0) begin
      hwin_ok.push_back((hwin.sel == 2'd0) ? rtt_table[hwin.llid] : 0);
    end
  end

  // GATE CONSUMER
  always @(posedge clk) begin
    gate_done_t d;
    done_pend_t p;
    if (!rst_n) begin
      gate_ready      <= 1'b0;
      gate_done_valid <= 1'b0;
      done_q.delete();
    end else begin
      gate_done_valid <= 1'b0;
      // Marks land at this edge, so windows may be popped from the next one
      if (gate_done_valid) begin
        for (int i = 0; i < int'(gate_done.count); i++) done_sent[done_first_k+i] = 1'b1;
      end
      if (gate_valid && gate_ready) begin
        check_gate();
        d.win_idx = gate.win_idx;
        d.count = gate.count;
        d.cancelled = rnd() % 100 < cancel_pct;
        p.due = cycle + rnd_range(1, 3);
        p.done = d;
        p.first_k = gate_k;
        for (int i = 0; i < int'(gate.count); i++) gate_cancel[gate_k+i] = d.cancelled;
        done_q.push_back(p);
        gate_k = gate_k + int'(gate.count);
      end
      if (done_q.size() != 0 && done_q[0].due <= cycle) begin
        p = done_q.pop_front();
        gate_done_valid <= 1'b1;
        gate_done       <= p.done;
        done_first_k    <= p.first_k;
      end
      gate_ready <= rnd() % 100 < gate_ready_pct;
    end
  end

  // A GATE holds exactly the requests of one group of the model
  task automatic check_gate();
    int count;
    accepted_t a;
    count = int'(gate.count);
    if (count < 1 || count > GATE_GRANTS_MAX) begin
      fail($sformatf("GATE with %0d grants", count));
      return;
    end
    if (gate_k + count > acc_n) begin
      fail("GATE for requests that were never taken");
      return;
    end
    if (int'(gate.win_idx) != gate_k % LIST_DEPTH)
      fail($sformatf("GATE list index %0d, expected %0d", gate.win_idx, gate_k % LIST_DEPTH));
    if (acc[gate_k].joins) fail($sformatf("GATE starts inside group %0d", acc[gate_k].group));
    if (gate_k + count < acc_n && acc[gate_k+count].joins)
      fail($sformatf("GATE of %0d grants leaves out the rest of its group", count));
    for (int i = 0; i < count; i++) begin
      a = acc[gate_k+i];
      if (a.group != acc[gate_k].group) fail("GATE holds requests of two groups");
      if (gate.llid != a.req.llid || gate.disc != a.req.disc)
        fail("GATE LLID or discovery flag differs from its requests");
      if (gate.grants[i].len != a.req.len) fail("GATE grant length differs from its request");
      if (a.req.disc && count != 1) fail("discovery grant shares a GATE");
      if (i < count - 1 && a.req.last) fail("request with last set did not close its GATE");
      gate_start[gate_k+i] = longint'(gate.grants[i].start);
      gate_taken[gate_k+i] = 1'b1;
    end
    if (use_issue && acc[gate_k].src == SRC_DBA && !acc[gate_k].req.last) begin
      if (count == 2 && acc[gate_k+1].req.last) split_gates++;
      else if (count == 1) split_alone++;
      else fail($sformatf("allocator split went out as a GATE of %0d grants", count));
    end
    gates_by_count[count]++;
    gate_serial++;
  endtask

  always @(posedge clk) begin
    if (rst_n && evt != '0) fail("grant unit drove an event");
  end

  // PLACEMENT REPORTS
  always @(posedge clk) begin
    if (rst_n && place_valid) begin
      while (place_k < acc_n && acc[place_k].src != SRC_DISC) place_k++;
      if (place_k >= acc_n) begin
        fail("placement report with no discovery request");
      end else begin
        if (place.llid != acc[place_k].req.llid || place.disc != acc[place_k].req.disc)
          fail("placement report for another request");
        place_start[place_k] = longint'(place.start);
        place_stop[place_k]  = longint'(place.stop);
        place_seen[place_k]  = 1'b1;
        place_k++;
      end
    end
  end

  // LIST CONSUMER AND PLACEMENT CHECK
  always @(posedge clk) begin
    bit do_pop;
    if (!rst_n) begin
      win_pop <= 1'b0;
    end else begin
      do_pop = win_valid && !win_pop && !pop_hold && pop_k < acc_n && done_sent[pop_k]
          && rnd() % 100 < pop_pct;
      if (win_valid && win_pop) begin
        check_window(pop_k);
        pop_k++;
      end
      win_pop <= do_pop;
    end
  end

  // SCHEDULE BUSY
  // The burst receiver's hold is modelled as a few cycles from the cycle
  // after each pop. The busy output is checked every cycle against its
  // terms, a list credit being in use from the cycle after a request is
  // taken up to its window's pop. A raise, tried now and then, is taken only
  // on an idle schedule and then holds placement for two cycles.
  int open_left;
  longint busy_taken;
  longint busy_popped;
  int hold_pct;
  int holds_random;
  int busy_cycles;
  int idle_cycles;
  bit hold_manual;
  int hold_left;

  always @(posedge clk) begin
    bit expect_busy;
    if (!rst_n) begin
      busy_taken = 0;
      busy_popped = 0;
      open_left = 0;
      hold_left = 0;
      win_open <= 1'b0;
      if (!hold_manual) place_hold <= 1'b0;
    end else begin
      expect_busy = disc_valid || dba_valid || host_valid || win_open || busy_taken != busy_popped;
      if (sched_busy !== expect_busy)
        fail($sformatf("schedule busy %0b, expected %0b (%0d taken, %0d popped, open %0b)",
                       sched_busy, expect_busy, busy_taken, busy_popped, win_open));
      if (expect_busy) busy_cycles++;
      else idle_cycles++;
      if (place_hold && (disc_ready || dba_ready || host_ready))
        fail("request taken during the placement hold");
      busy_taken += longint'(disc_ready || dba_ready || host_ready);
      if (win_pop && win_valid) begin
        busy_popped++;
        open_left = int'($urandom_range(0, 6));
        win_open <= 1'b1;
      end else if (open_left > 0) begin
        open_left--;
      end else begin
        win_open <= 1'b0;
      end
      if (!hold_manual) begin
        if (hold_left > 0) hold_left--;
        if (hold_left == 0 && !sched_busy && int'($urandom_range(0, 99)) < hold_pct) begin
          hold_left = 2;
          holds_random++;
        end
        place_hold <= hold_left > 0;
      end
    end
  end

  task automatic check_window(input int k);
    accepted_t a;
    longint a64;
    longint stop64;
    longint earliest;
    longint span;
    longint space;
    tq_t exp_bd;
    tq_t exp_stop;
    if (k >= acc_n) begin
      fail("window popped with no request");
      return;
    end
    a = acc[k];
    a64 = near64(win.start, a.now64);
    earliest = a.now64 + longint'(a.cfg_now.gate_lead) + longint'(a.rtt) + DRAIN_TQ;
    if (a.now64 + longint'(a.cfg_now.rx_reset_lead) + 6 > earliest)
      earliest = a.now64 + longint'(a.cfg_now.rx_reset_lead) + 6;
    span = longint'(a.req.len) + (a.req.disc ? DISC_SPAN_TQ : 0);
    stop64 = a64 + span;
    if (a64 < next_free64) fail($sformatf("window %0d overlaps the previous one", k));
    if (a64 < earliest)
      fail($sformatf("window %0d starts before now + max(GATE_LEAD + RTT + 200, LEAD + 6)", k));
    if (a64 != next_free64 && a64 > earliest + 2)
      fail(
          $sformatf(
          "window %0d at %0d, neither next_free %0d nor earliest %0d", k, a64, next_free64, earliest
          ));

    // Spacing from the previous window, and for two windows placed with one
    // configuration the rules that the gap serves: bursts at opposite ends of
    // their tolerance do not overlap, the decoder gets its burst overhead, and
    // the next receiver reset comes after the previous burst's hold
    if (have_prev) begin
      space = a64 - prev_stop64;
      if (space < prev_gap)
        fail($sformatf(
             "window %0d starts %0d TQ after the previous end, gap %0d", k, space, prev_gap));
      if (space == prev_gap) packed_pairs++;
      if (a.cfg == prev_cfg) begin
        rule_pairs++;
        if (space < 2 * longint'(a.cfg.win_tol))
          fail($sformatf(
               "window %0d starts %0d TQ after the previous end, under twice WIN_TOL %0d",
               k,
               space,
               a.cfg.win_tol
               ));
        if (longint'(a.cfg.laser_on) + longint'(a.cfg.sync_time) + space
            < longint'(a.cfg.win_tol) + 4)
          fail($sformatf(
               "window %0d: overhead %0d + %0d + space %0d below WIN_TOL %0d + 4",
               k,
               a.cfg.laser_on,
               a.cfg.sync_time,
               space,
               a.cfg.win_tol
               ));
        if (!reset_after_hold(prev_stop64, a64, a.cfg))
          fail($sformatf(
               "window %0d: receiver reset due at %0d TQ, inside the hold of the burst ending by %0d",
               k,
               a64 - longint'(a.cfg.rx_reset_lead),
               prev_stop64 + longint'(a.cfg.win_tol)
               ));
      end
    end
    check_codewords(k, a, a64, stop64, have_prev && a.cfg == prev_cfg);

    exp_bd   = win.start + tq_t'(a.cfg.laser_on) + tq_t'(a.cfg.sync_time);
    exp_stop = win.start + tq_t'(span);
    if (win.bd != exp_bd || win.stop != exp_stop) fail("window BD or stop time wrong");
    if (win.llid != a.req.llid || win.disc != a.req.disc) fail("window LLID or flag wrong");
    windows_checked++;
    if (win.cancelled) windows_cancelled++;
    if (win.cancelled != gate_cancel[k])
      fail($sformatf("window %0d cancelled mark %0b, expected %0b", k, win.cancelled, gate_cancel[k]
           ));
    if (!gate_taken[k]) fail("window popped before its GATE was taken");
    else if (tq_t'(gate_start[k]) != (a.req.disc ? win.start : win.start - tq_t'(a.rtt)))
      fail($sformatf("window %0d GATE start wrong", k));
    if (a.src == SRC_DISC) begin
      if (!place_seen[k]) fail("discovery request with no placement report");
      else if (tq_t'(place_start[k]) != win.start || tq_t'(place_stop[k]) != win.stop)
        fail("placement report differs from the window");
    end
    next_free64 = stop64 + rule_gap(a.cfg);
    have_prev = 1'b1;
    prev_stop64 = stop64;
    prev_gap = rule_gap(a.cfg);
    prev_cfg = a.cfg;
  endtask

  // Codeword spacing at the decoder for bursts in consecutive windows of one
  // configuration, each landing anywhere within its tolerance. A burst's
  // first codeword starts at the earliest 2/5 TQ after its delimiter. Its
  // last one starts at the latest 6 blocks (12 fifths) before the window end
  // plus WIN_TOL, and the one before that 37 blocks (74 fifths) before it. A
  // window holds a codeword from 3 TQ past the burst overhead and two from
  // 16 TQ. Every codeword must start at least 34 blocks (68 fifths) after
  // the codeword two places before it.
  localparam longint CODEWORD_SPACE = 68;

  task automatic check_codewords(input int k, input accepted_t a, input longint start,
                                 input longint stop, input bit same_cfg);
    longint overhead;
    longint room;
    longint first;
    longint limit;
    if (!same_cfg) begin
      codeword_last_valid   = 1'b0;
      codeword_second_valid = 1'b0;
    end
    overhead = longint'(a.cfg.laser_on) + longint'(a.cfg.sync_time);
    room = stop - start - overhead;
    first = 5 * (start + overhead - longint'(a.cfg.win_tol)) + 2;
    limit = 5 * (stop + longint'(a.cfg.win_tol));
    if (room < 3) return;

    if (codeword_second_valid) begin
      codeword_checks++;
      if (first - codeword_second < codeword_space_min)
        codeword_space_min = first - codeword_second;
      if (first - codeword_second < CODEWORD_SPACE)
        fail($sformatf(
             "window %0d: first codeword %0d fifths after the one two places before",
             k,
             first - codeword_second
             ));
    end
    if (room >= 16 && codeword_last_valid) begin
      codeword_checks++;
      if (first + 62 - codeword_last < CODEWORD_SPACE)
        fail($sformatf(
             "window %0d: second codeword %0d fifths after the one two places before",
             k,
             first + 62 - codeword_last
             ));
    end

    if (room >= 16) begin
      codeword_second = limit - 74;
      codeword_second_valid = 1'b1;
    end else begin
      codeword_second = codeword_last;
      codeword_second_valid = codeword_last_valid;
    end
    codeword_last = limit - 12;
    codeword_last_valid = 1'b1;
  endtask

  // PHASES
  task automatic clear_model();
    acc_n = 0;
    pop_k = 0;
    gate_k = 0;
    place_k = 0;
    gate_serial = 0;
    next_free64 = 0;
    have_prev = 1'b0;
    codeword_last_valid = 1'b0;
    codeword_second_valid = 1'b0;
    for (int i = 0; i < LLID_N; i++) rtt_table[i] = 0;
    for (int i = 0; i < MAX_PLACED; i++) begin
      gate_taken[i]  = 1'b0;
      gate_cancel[i] = 1'b0;
      done_sent[i]   = 1'b0;
      place_seen[i]  = 1'b0;
    end
  endtask

  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_sweep();
    while (sweep_busy) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic drain(input int cycles);
    int old;
    old = traffic_pct;
    traffic_pct = 0;
    repeat (cycles) @(posedge clk);
    traffic_pct = old;
  endtask

  // Wait until every request has been taken and its window popped
  task automatic settle(input int limit);
    int n;
    n = 0;
    while (n < limit && (disc_q.size() != 0 || dba_q.size() != 0 || host_q.size() != 0
           || disc_valid || dba_valid || host_valid || pop_k != acc_n || !issue_idle)) begin
      @(posedge clk);
      n++;
    end
    repeat (5) @(posedge clk);
    if (pop_k != acc_n || disc_valid || dba_valid || host_valid)
      fail($sformatf("not settled after %0d cycles: %0d taken, %0d popped", limit, acc_n, pop_k));
  endtask

  task automatic check_outputs_idle();
    if (gate_valid || win_valid || place_valid || hwin_ack)
      fail("outputs not idle during reset and sweep");
    if (disc_ready || dba_ready || host_ready) fail("request taken during reset or sweep");
  endtask

  // Directed stimulus is pushed at the falling edge of cycle c and offered
  // from cycle c + 1.
  task automatic at_cycle(input longint c);
    @(negedge clk);
    while (cycle < c) @(negedge clk);
  endtask

  function automatic grant_req_t ack_req(input llid_t llid);
    return '{disc: 1'b0, llid: llid, len: cfg.ack_len, last: 1'b1, rate_1g: 1'b0};
  endfunction

  function automatic grant_req_t disc_window();
    return '{disc: 1'b1, llid: 8'd0, len: cfg.disc_len, last: 1'b1, rate_1g: 1'b0};
  endfunction

  task automatic push_split(input llid_t llid, input int len);
    @(negedge clk);
    issue_valid    <= 1'b1;
    issue_grant.llid <= llid;
    issue_grant.len  <= CAP_W'(len);
    @(negedge clk);
    issue_valid <= 1'b0;
  endtask

  // Index of the next request taken from a source, from index from on
  task automatic wait_taken(input src_e src, input int from, output int k);
    k = from;
    forever begin
      while (k < acc_n && acc[k].src != src) k++;
      if (k < acc_n) return;
      @(negedge clk);
    end
  endtask

  // A host group's first piece, offered alone from cycle p so that it is
  // taken then. The caller is left in cycle p and can offer a request from
  // p + 1.
  task automatic host_opener(input grant_req_t piece, output longint p);
    at_cycle(cycle + 2);
    host_q.push_back(piece);
    p = cycle + 1;
    at_cycle(p);
  endtask

  // Index of the first host request taken from index first on, which must
  // have been taken in cycle p
  task automatic host_taken(input int first, input longint p, output int k);
    wait_taken(SRC_HOST, first, k);
    if (acc[k].cycle != p)
      fail($sformatf("host piece taken in cycle %0d, offered from %0d", acc[k].cycle, p));
  endtask

  // MIXED TRAFFIC
  task automatic run_smoke();
    int taken_before;
    int room;

    $display("tb_grant: mixed traffic");
    traffic_pct = 30;
    repeat (15000) @(posedge clk);
    drain(3000);
    if (pop_k != acc_n) fail($sformatf("%0d windows taken, %0d popped", acc_n, pop_k));

    // Slow GATE consumer fills the GATE FIFO
    $display("tb_grant: GATE FIFO backpressure");
    gate_ready_pct = 3;
    repeat (4000) @(posedge clk);
    gate_ready_pct = 80;
    drain(3000);
    if (pop_k != acc_n) fail("windows left after GATE backpressure");

    // The list fills and stops taking requests until a pop. A group's first
    // request needs room for 4 windows, so the last few entries may be left
    // for single requests, which fill it.
    $display("tb_grant: full list");
    pop_hold = 1'b1;
    disc_on = 1'b0;
    traffic_pct = 60;
    taken_before = acc_n;
    repeat (3000) @(posedge clk);
    traffic_pct = 0;
    repeat (200) @(posedge clk);
    room = LIST_DEPTH - (acc_n - taken_before);
    if (room < 0 || room >= GATE_GRANTS_MAX)
      fail($sformatf(
           "list took %0d windows, expected %0d to %0d",
           acc_n - taken_before,
           LIST_DEPTH - GATE_GRANTS_MAX + 1,
           LIST_DEPTH
           ));
    if (room > 0 && dbaq_valid && dbaq_req.last)
      fail("allocator single left out of a list with room");
    // A host single may wait behind an allocator group opener that waits for
    // room, because the arbiter picks the source before it checks for room
    if (room > 0 && host_valid && host_req.last && !disc_valid && !dba_valid)
      fail("host single left out of a list with room");
    for (int i = 0; i < room; i++) disc_q.push_back(ack_req(llid_t'(i)));
    repeat (50) @(posedge clk);
    if (acc_n - taken_before != LIST_DEPTH)
      fail($sformatf("list took %0d windows, expected %0d", acc_n - taken_before, LIST_DEPTH));
    if (!win_valid) fail("full list shows no head");
    disc_q.push_back(ack_req(8'd3));
    repeat (50) @(posedge clk);
    if (acc_n - taken_before != LIST_DEPTH) fail("request taken by a full list");
    pop_hold = 1'b0;
    disc_on  = 1'b1;
    drain(6000);
    if (pop_k != acc_n) fail("windows left after the full list");

    // Reset in mid-traffic, outputs quiet and RTT table cleared by the sweep
    $display("tb_grant: reset under traffic");
    traffic_pct = 40;
    repeat (700) @(posedge clk);
    do_reset(3);
    repeat (100) begin
      @(posedge clk);
      check_outputs_idle();
    end
    wait_sweep();
    repeat (300) @(posedge clk);
    drain(3000);
    if (pop_k != acc_n) fail("windows left after the reset");

    // Idle 40 s after reset, then a discovery window: next_free must not look
    // like the future once now has moved 2.5e9 TQ past it
    $display("tb_grant: discovery after 40 s idle");
    traffic_pct = 0;
    rtt_wr_pct = 0;
    hwin_pct = 0;
    do_reset(2);
    wait_sweep();
    jump_tq = 1_000_000;
    repeat (2500) @(posedge clk);
    jump_tq = 0;
    repeat (3) @(posedge clk);
    if (horizon != 0) fail($sformatf("horizon %0d after a long idle", horizon));
    taken_before = acc_n;
    disc_q.push_back(disc_window());
    repeat (40) @(posedge clk);
    if (acc_n != taken_before + 1) begin
      fail("discovery request not taken after the idle");
    end else begin
      if (pop_k != acc_n) fail("discovery window not popped");
      if (!place_seen[taken_before] || longint'(tq_t'(place_start[taken_before] - acc[taken_before].now64)) > 1000)
        fail("first window after 40 s not placed near now");
      $display("tb_grant: now %0d, window at %0d", acc[taken_before].now64, near64(
               tq_t'(place_start[taken_before]), acc[taken_before].now64));
    end
    if (horizon == 0 || horizon > 32'd14000)
      fail($sformatf("horizon %0d after one window", horizon));

    // Traffic again after the idle
    traffic_pct = 30;
    rtt_wr_pct = 5;
    hwin_pct = 3;
    repeat (5000) @(posedge clk);
    drain(3000);
    if (pop_k != acc_n) fail("windows left at the end");
  endtask

  // SPLIT GRANTS
  // Split pairs come from the allocator's issue stage. Discovery and
  // REGISTER_ACK requests are offered before, between and after the halves,
  // then with the list and the GATE FIFO nearly full, and the second half is
  // withdrawn once. Host groups meet discovery requests the same way.
  task automatic run_split();
    longint p;
    int k;
    int h;
    int first;
    int pairs;
    int fill;
    int disc_between;

    $display("tb_grant: split pairs against discovery requests");
    use_issue = 1'b1;
    rtt_wr_pct = 0;
    hwin_pct = 0;
    pairs = 0;
    disc_between = 0;

    // The pair is pushed into the issue stage in cycle p. The first half is
    // offered from p + 2 and the second from the cycle after the first is
    // taken. Discovery is offered from p + 1 (before the halves) to p + 6,
    // one request or two in a row.
    for (int offset = 0; offset < 6; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        at_cycle(cycle + 2);
        p = cycle;
        issue_valid      <= 1'b1;
        issue_grant.llid <= llid_t'(offset);
        issue_grant.len  <= CAP_W'(70000 + 97 * offset);
        if (offset > 0) begin
          @(negedge clk);
          issue_valid <= 1'b0;
          if (offset > 1) at_cycle(p + offset);
        end
        disc_q.push_back(kind == 0 ? disc_window() : ack_req(llid_t'(offset + 1)));
        if (offset % 2 == 1) disc_q.push_back(ack_req(llid_t'(offset + 2)));
        if (offset == 0) begin
          @(negedge clk);
          issue_valid <= 1'b0;
        end
        pairs++;
        settle(4000);
      end
    end
    for (int i = 0; i < acc_n; i++)
      if (acc[i].src == SRC_DISC && acc[i].blocked > 0) disc_between++;
    if (disc_between == 0) fail("no discovery request was offered between the halves");
    $display("RESULT: discovery requests held between split halves %0d, longest wait %0d cycles",
             disc_between, max_blocked[SRC_DISC]);

    rtt_wr_pct = 5;
    hwin_pct   = 3;

    // List nearly full: the first half waits for room for four windows,
    // far longer than 8 cycles, and the pair still goes out together. A
    // discovery window offered meanwhile is taken, and a host single is not,
    // although the list has room for it.
    $display("tb_grant: split pair at a nearly full list");
    for (int room = 1; room < GATE_GRANTS_MAX; room++) begin
      pop_hold = 1'b1;
      fill = LIST_DEPTH - room - (acc_n - pop_k);
      for (int i = 0; i < fill; i++) host_q.push_back(ack_req(llid_t'(i % 8)));
      while (host_q.size() != 0 || host_valid) @(posedge clk);
      first = acc_n;
      push_split(8'd9, 80000);
      pairs++;
      disc_q.push_back(disc_window());
      host_q.push_back('{disc: 1'b0, llid: 8'd12, len: 16'd50, last: 1'b1, rate_1g: 1'b0});
      repeat (60) @(posedge clk);
      for (int i = first; i < acc_n; i++) begin
        if (acc[i].src == SRC_DBA)
          fail($sformatf("split half taken with room for %0d windows", room - 1));
        if (acc[i].src == SRC_HOST)
          fail($sformatf("host single taken while the first half waited for room, %0d free",
                         room));
      end
      if (acc_n - first != 1) fail("discovery window not taken while the first half waited");
      pop_hold = 1'b0;
      wait_taken(SRC_DBA, first, k);
      if (acc[k].waited <= GROUP_WAIT)
        fail($sformatf("first half waited only %0d cycles at a full list", acc[k].waited));
      wait_taken(SRC_HOST, first, h);
      if (h < k + 2) fail("host single taken before the split pair");
      settle(6000);
    end

    // GATE FIFO full: the first half waits for a slot
    $display("tb_grant: split pair at a full GATE FIFO");
    gate_ready_pct = 0;
    repeat (20) @(posedge clk);
    for (int i = 0; i < GATE_FIFO_DEPTH + 2; i++) host_q.push_back(ack_req(llid_t'(i)));
    repeat (30) @(posedge clk);
    first = acc_n;
    push_split(8'd10, 90000);
    pairs++;
    disc_q.push_back(ack_req(8'd11));
    repeat (40) @(posedge clk);
    for (int i = first; i < acc_n; i++)
      if (acc[i].src == SRC_DBA) fail("split half taken with no GATE FIFO slot");
    gate_ready_pct = 80;
    settle(6000);

    // Second half withdrawn: the group closes with the first half alone in
    // the cycle after it opened, and a discovery request offered then waits
    // exactly that cycle
    $display("tb_grant: second half withdrawn");
    rtt_wr_pct = 0;
    hwin_pct   = 0;
    settle(4000);
    first = acc_n;
    at_cycle(cycle + 2);
    p = cycle;
    issue_valid      <= 1'b1;
    issue_grant.llid <= 8'd12;
    issue_grant.len  <= CAP_W'(75000);
    @(negedge clk);
    issue_valid <= 1'b0;
    at_cycle(p + 2);
    disc_q.push_back(ack_req(8'd13));
    @(posedge clk);
    registered[12] <= 1'b0;
    repeat (10) @(posedge clk);
    registered[12] <= 1'b1;
    settle(4000);
    wait_taken(SRC_DBA, first, k);
    if (acc[k].cycle != p + 2) fail("first half not taken in the first cycle it was offered");
    if (k + 1 >= acc_n || acc[k+1].src != SRC_DISC || acc[k+1].cycle != p + 4
        || acc[k+1].blocked != 1)
      fail("discovery request not taken in the cycle after the withdrawn half");
    if (split_alone != 1)
      fail($sformatf("%0d GATEs of a withdrawn split, expected 1", split_alone));
    if (split_gates != pairs)
      fail($sformatf("%0d split pairs in one GATE, expected %0d", split_gates, pairs));
    use_issue = 1'b0;

    // Host groups: a discovery request waits for the group, which closes
    // with its last piece, its fourth piece or 8 cycles without one
    $display("tb_grant: host groups against discovery requests");
    rtt_wr_pct = 0;
    hwin_pct   = 0;
    begin
      grant_req_t piece;
      piece = '{disc: 1'b0, llid: 8'd5, len: 16'd300, last: 1'b0, rate_1g: 1'b0};

      // Second piece 5 cycles after the first
      first = acc_n;
      host_opener(piece, p);
      disc_q.push_back(disc_window());
      at_cycle(p + 4);
      piece.last = 1'b1;
      host_q.push_back(piece);
      settle(4000);
      host_taken(first, p, k);
      if (acc[k+1].src != SRC_HOST || !acc[k+1].joins || acc[k+1].cycle != p + 5)
        fail("host piece 5 cycles after the first did not join its group");
      if (acc[k+2].src != SRC_DISC || acc[k+2].blocked != 5)
        fail($sformatf(
             "discovery request held %0d cycles by a host group, expected 5", acc[k+2].blocked));

      // Four pieces 8 cycles apart: the discovery request waits 24 cycles
      first = acc_n;
      piece.last = 1'b0;
      host_opener(piece, p);
      disc_q.push_back(ack_req(8'd6));
      for (int i = 1; i < GATE_GRANTS_MAX; i++) begin
        at_cycle(p + 8 * i - 1);
        host_q.push_back(piece);
      end
      settle(4000);
      host_taken(first, p, k);
      for (int i = 1; i < GATE_GRANTS_MAX; i++)
      if (!acc[k+i].joins) fail($sformatf("host piece %0d did not join at 8 cycles", i));
      if (acc[k+GATE_GRANTS_MAX].src != SRC_DISC || acc[k+GATE_GRANTS_MAX].blocked != HOLD_HOST)
        fail($sformatf(
             "discovery request held %0d cycles, expected %0d",
             acc[k+GATE_GRANTS_MAX].blocked,
             HOLD_HOST
             ));

      // Second piece 9 cycles after the first: the group has timed out
      first = acc_n;
      host_opener(piece, p);
      disc_q.push_back(ack_req(8'd7));
      at_cycle(p + 8);
      piece.last = 1'b1;
      host_q.push_back(piece);
      settle(4000);
      host_taken(first, p, k);
      if (acc[k+1].src != SRC_DISC || acc[k+1].blocked != GROUP_WAIT)
        fail("discovery request not taken when the host group timed out");
      if (acc[k+2].src != SRC_HOST || acc[k+2].joins)
        fail("host piece 9 cycles after the first joined its group");
    end
  endtask

  // GAP SWEEP
  // Register settings that make each term of the gap the largest, the
  // tolerance and the reset lead at their extremes, each with requests from
  // every source placed back to back, then settings changed under traffic.
  typedef struct {
    int laser_on;
    int laser_off;
    int sync_time;
    int guard;
    int win_tol;
    int rx_reset_lead;
  } burst_cfg_t;

  task automatic set_burst(input burst_cfg_t b);
    @(negedge clk);
    cfg.laser_on      <= 16'(b.laser_on);
    cfg.laser_off     <= 16'(b.laser_off);
    cfg.sync_time     <= 16'(b.sync_time);
    cfg.guard         <= 16'(b.guard);
    cfg.win_tol       <= 8'(b.win_tol);
    cfg.rx_reset_lead <= 16'(b.rx_reset_lead);
  endtask

  task automatic run_gap();
    burst_cfg_t settings[$];
    burst_cfg_t b;
    int packed_before;
    int rules_before;
    int codewords_before;
    longint overhead;
    longint gap;

    $display("tb_grant: gap sweep");
    rtt_wr_pct = 0;
    hwin_pct   = 3;
    settings.push_back('{0, 0, 5, 0, 2, 0});  // bursts 2 TQ early and late would overlap under 2 + 4 - 5
    settings.push_back('{0, 0, 5, 0, 2, 16});  // a pulse due inside the previous burst under 2 + 4 - 5
    settings.push_back('{0, 0, 5, 0, 20, 0});
    settings.push_back('{0, 0, 5, 0, 0, 0});  // the smallest gap, 7 TQ
    settings.push_back('{0, 0, 5, 0, 255, 0});  // twice WIN_TOL at its largest
    settings.push_back('{0, 0, 0, 0, 255, 0});  // below the register file's SYNC_TIME floor
    settings.push_back('{0, 0, 0, 0, 0, 0});
    settings.push_back('{0, 0, 5, 0, 0, 65535});  // RX_RESET_LEAD at its largest
    settings.push_back('{0, 0, 5, 0, 255, 65535});
    settings.push_back('{0, 40, 5, 0, 0, 0});  // LASER_OFF + GUARD exactly at the reset term
    settings.push_back('{3, 0, 5, 0, 100, 16});
    settings.push_back('{1, 3, 5, 2, 20, 30});
    settings.push_back('{10, 10, 5, 10, 10, 2});
    settings.push_back('{32, 32, 50, 4, 2, 16});  // reset values
    settings.push_back('{65535, 65535, 65535, 65535, 255, 65535});  // every field at its largest
    for (int i = 0; i < 8; i++)
      settings.push_back('{rnd_range(0, 40), rnd_range(0, 20), rnd_range(0, 40), rnd_range(0, 20),
                         rnd_range(0, 255), rnd_range(0, 64)});

    foreach (settings[i]) begin
      b = settings[i];
      set_burst(b);
      repeat (4) @(posedge clk);
      gap = rule_gap(cfg);
      packed_before = packed_pairs;
      rules_before = rule_pairs;
      codewords_before = codeword_checks;
      codeword_space_min = 64'h7FFF_FFFF_FFFF_FFFF;
      @(negedge clk);
      for (int j = 0; j < 4; j++) begin
        host_q.push_back('{disc: 1'b0, llid: llid_t'(j), len: 16'(rnd_range(1, 300)), last: 1'b1, rate_1g: 1'b0
                         });
        dba_q.push_back('{disc: 1'b0, llid: llid_t'(j + 4), len: 16'(rnd_range(1, 300)),
                        last: 1'b1, rate_1g: 1'b0});
        disc_q.push_back(j % 2 == 0 ? disc_window() : ack_req(llid_t'(j)));
      end
      host_q.push_back('{disc: 1'b0, llid: 8'd2, len: 16'd1, last: 1'b0, rate_1g: 1'b0});
      host_q.push_back('{disc: 1'b0, llid: 8'd2, len: 16'd1, last: 1'b1, rate_1g: 1'b0});

      // A burst of four codewords ending on one data block exactly at its
      // window end, then two bursts of one shortened codeword each
      overhead = longint'(b.laser_on) + longint'(b.sync_time);
      if (overhead + 40 <= 65535) begin
        host_q.push_back('{disc: 1'b0, llid: 8'd3, len: 16'(overhead + 40), last: 1'b1, rate_1g: 1'b0});
        host_q.push_back('{disc: 1'b0, llid: 8'd3, len: 16'(overhead + 3), last: 1'b1, rate_1g: 1'b0});
        host_q.push_back('{disc: 1'b0, llid: 8'd3, len: 16'(overhead + 3), last: 1'b1, rate_1g: 1'b0});
      end
      settle(8000);
      $display(
          "RESULT: LASER_ON %0d LASER_OFF %0d SYNC_TIME %0d GUARD %0d WIN_TOL %0d RX_RESET_LEAD %0d: gap %0d, %0d back to back, %0d codeword pairs, nearest %0.1f blocks apart",
          b.laser_on, b.laser_off, b.sync_time, b.guard, b.win_tol, b.rx_reset_lead, gap,
          packed_pairs - packed_before, codeword_checks - codewords_before,
          codeword_checks == codewords_before ? 0.0 : real'(codeword_space_min) / 2.0);
      if (packed_pairs - packed_before < 8)
        fail($sformatf(
             "setting %0d placed only %0d windows back to back", i, packed_pairs - packed_before));
      if (rule_pairs - rules_before < 12)
        fail($sformatf("setting %0d checked only %0d window pairs", i, rule_pairs - rules_before));
      // With every field at its largest no window has room for a codeword
      if (overhead + 40 <= 65535 && codeword_checks - codewords_before < 8)
        fail($sformatf(
             "setting %0d checked only %0d codeword pairs", i, codeword_checks - codewords_before));
    end

    // Settings changed under traffic, some within a cycle of a request
    $display("tb_grant: settings changed under traffic");
    traffic_pct = 60;
    rtt_wr_pct  = 5;
    for (int i = 0; i < 60; i++) begin
      b = settings[rnd_range(0, settings.size()-2)];
      set_burst(b);
      repeat (rnd_range(1, 60)) @(posedge clk);
    end
    set_burst('{32, 32, 50, 4, 2, 16});
    traffic_pct = 0;
    settle(8000);
  endtask

  // RAISES AGAINST REQUESTS
  // The register file's side is played by the testbench: a raise set up in
  // cycle s is refused when the schedule is busy in s, and otherwise holds
  // placement in s + 1 and s + 2 while the new values apply from s + 2.
  task automatic raise_setup(input longint s, input cfg_t new_cfg, output bit taken);
    at_cycle(s);
    taken = !sched_busy;
    if (!taken) return;
    @(posedge clk);
    #1;
    place_hold = 1'b1;
    @(posedge clk);
    #1;
    cfg = new_cfg;
    @(posedge clk);
    #1;
    place_hold = 1'b0;
  endtask

  task automatic run_hold();
    cfg_t base;
    cfg_t raised;
    longint s;
    int first;
    int k;
    bit taken;
    longint a64;
    longint lead_term;

    $display("tb_grant: raises against requests in the same cycles");
    rtt_wr_pct = 0;
    hwin_pct = 0;
    hold_manual = 1'b1;
    place_hold = 1'b0;
    cfg.gate_lead = 16'd0;
    base = cfg;
    raised = cfg;
    raised.win_tol = 8'd255;
    raised.rx_reset_lead = 16'd262;
    settle(4000);

    // A request first offered in the setup cycle makes the raise refused,
    // and is taken in that cycle
    first = acc_n;
    at_cycle(cycle + 2);
    s = cycle + 1;
    host_q.push_back(ack_req(8'd1));
    raise_setup(s, raised, taken);
    if (taken) fail("raise taken with a request offered in its setup cycle");
    settle(4000);
    wait_taken(SRC_HOST, first, k);
    if (acc[k].cycle != s) fail($sformatf("request offered in cycle %0d taken in %0d", s, acc[k].cycle));

    // First offered in the cycle after the setup cycle: held two cycles,
    // taken in s + 3 and placed with the new values, the lead term included,
    // on a schedule whose next_free has fallen behind
    while (horizon != 0) @(posedge clk);
    first = acc_n;
    at_cycle(cycle + 2);
    s = cycle + 1;
    fork
      raise_setup(s, raised, taken);
      begin
        at_cycle(s);
        disc_q.push_back(disc_window());
      end
    join
    if (!taken) fail("raise refused on an idle schedule");
    settle(4000);
    wait_taken(SRC_DISC, first, k);
    if (acc[k].cycle != s + 3)
      fail($sformatf("request first offered in cycle %0d taken in %0d, expected %0d", s + 1,
                     acc[k].cycle, s + 3));
    if (acc[k].cfg != raised || acc[k].cfg_now != raised) fail("request after the hold placed with the old values");
    if (!place_seen[k]) begin
      fail("discovery window after the hold has no placement report");
    end else begin
      a64 = near64(tq_t'(place_start[k]), acc[k].now64);
      lead_term = longint'(raised.rx_reset_lead) + 6;
      $display("RESULT: window after the raise placed %0d TQ after now, LEAD + 6 = %0d", a64 - acc[k].now64,
               lead_term);
      if (a64 - acc[k].now64 < lead_term || a64 - acc[k].now64 > lead_term + 1)
        fail($sformatf("window after the raise placed %0d TQ after now, expected LEAD + 6 = %0d",
                       a64 - acc[k].now64, lead_term));
    end

    // The append of a window taken three cycles before the setup cycle
    // keeps the schedule busy, and so does its list entry
    first = acc_n;
    at_cycle(cycle + 2);
    s = cycle + 1;
    disc_q.push_back(ack_req(8'd2));
    at_cycle(s + 2);
    raise_setup(s + 3, base, taken);
    if (taken) fail("raise taken in the cycle of an append");
    if (win_valid) fail("window listed before its append");
    settle(4000);
    wait_taken(SRC_DISC, first, k);
    if (acc[k].cycle != s) fail("request for the append case not taken when first offered");

    // The burst receiver's hold alone: busy up to and including its last
    // cycle, idle from the next
    at_cycle(cycle + 10);
    s = cycle;
    @(posedge clk);
    #1;
    force win_open = 1'b1;
    raise_setup(s + 3, raised, taken);
    if (taken) fail("raise taken in the last cycle the burst receiver holds a window");
    @(posedge clk);
    #1;
    release win_open;
    win_open = 1'b0;
    raise_setup(s + 4, base, taken);
    if (!taken) fail("raise refused in the cycle after the burst receiver's hold");

    // Requests meeting the hold at random
    hold_manual = 1'b0;
    hold_pct = 20;
    traffic_pct = 4;
    rtt_wr_pct = 5;
    repeat (20000) @(posedge clk);
    traffic_pct = 0;
    settle(8000);
    $display("RESULT: %0d random raises taken, schedule busy %0d cycles and idle %0d", holds_random,
             busy_cycles, idle_cycles);
    if (holds_random < 50) fail($sformatf("only %0d random raises taken", holds_random));
    cfg = base;
  endtask

  initial begin
    longint seed;
    string  test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    errors = 0;
    cycle = 0;
    jump_tq = 0;
    packed_pairs = 0;
    rule_pairs = 0;
    codeword_checks = 0;
    codeword_space_min = 64'h7FFF_FFFF_FFFF_FFFF;
    split_gates = 0;
    split_alone = 0;
    group_serial = 0;
    max_blocked = '{0, 0, 0};
    cfg = '0;
    cfg.laser_on = 16'd32;
    cfg.laser_off = 16'd32;
    cfg.sync_time = 16'd50;
    cfg.guard = 16'd4;
    cfg.win_tol = 8'd2;
    cfg.gate_lead = 16'd625;
    cfg.disc_len = 16'd200;
    cfg.ack_len = 16'd100;
    use_issue = 1'b0;
    issue_valid = 1'b0;
    issue_grant = '0;
    issue_og = CAP_W'(32 + 4);
    registered = '1;
    traffic_pct = 0;
    gate_ready_pct = 80;
    pop_pct = 50;
    cancel_pct = 20;
    rtt_wr_pct = 5;
    hwin_pct = 3;
    pop_hold = 1'b0;
    disc_on = 1'b1;
    hold_manual = 1'b0;
    hold_pct = 1;
    holds_random = 0;
    busy_cycles = 0;
    idle_cycles = 0;
    clear_model();
    for (int i = 0; i < LLID_N; i++) rtt_table[i] = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Outputs stay quiet through the sweep
    repeat (20) begin
      @(posedge clk);
      check_outputs_idle();
    end
    wait_sweep();

    case (test)
      "smoke": run_smoke();
      "split": run_split();
      "gap":   run_gap();
      "hold":  run_hold();
      default: fail($sformatf("unknown test %s", test));
    endcase

    $display("tb_grant: %0d windows checked, %0d cancelled, %0d host reads", windows_checked,
             windows_cancelled, host_reads);
    $display("tb_grant: GATEs with 1, 2, 3, 4 grants: %0d %0d %0d %0d", gates_by_count[1],
             gates_by_count[2], gates_by_count[3], gates_by_count[4]);
    $display("RESULT: %0d window pairs spaced by the rule, %0d at exactly the gap", rule_pairs,
             packed_pairs);
    $display("RESULT: %0d codeword pairs checked for the decoder's spacing", codeword_checks);
    $display("RESULT: longest wait behind a group: discovery %0d, allocator %0d, host %0d cycles",
             max_blocked[SRC_DISC], max_blocked[SRC_DBA], max_blocked[SRC_HOST]);
    if (windows_checked == 0) fail("no window checked");
    $display("tb_grant: %0d errors", errors);
    if (errors == 0) $display("tb_grant: PASS");
    else $error("tb_grant: FAIL");
    $finish;
  end

endmodule
