// PMA and fiber model: one downstream receiver, the ONUs of the reference model, the upstream line.
module bat_tb_pma
  import bat_tb_pkg::*;
  import bat_tb_sb_pkg::*;
(
    input  logic         i_clk,
    input  longint       i_cycle,
    input  longint       i_time_origin,  // first cycle of localTime zero
    input  logic         i_tx_on,
    input  logic [131:0] i_tx_data,
    input  logic         i_tx_laser_en,
    output logic [131:0] o_rx_data,
    output logic         o_rx_sd,
    input  logic         i_rx_reset,
    output logic [ 15:0] o_rx1g_data,
    input  logic         i_rx_rate
);

  typedef struct {
    longint     arrival;
    int         onu;
    int         llid;
    bit [479:0] frame;
  } delivery_t;

  // A unicast burst as the OLT will see it
  typedef struct {
    longint start_bit;     // OLT line bit at which its first bit arrives
    longint bd_cycle;      // cycle in which its delimiter reaches the OLT
    longint end_cycle;     // cycle in which its last bit does
    longint report_bytes;  // queued bytes of its REPORT, -1 without one
  } us_burst_t;

  // FIBER
  int        onus;
  bit        onu_1g[MAX_ONUS];
  longint    ds_delay[MAX_ONUS];  // line bits, OLT to ONU
  longint    us_delay[MAX_ONUS];  // line bits, ONU to OLT
  longint    due[MAX_ONUS];
  longint    next_due = 64'h7FFF_FFFF_FFFF_FFFF;
  bit        due_dirty;
  delivery_t deliveries[$];

  // Slow drift of every fiber, one line bit each way every drift_period cycles
  int        drift_period;
  int        drift_step;
  longint    drift_total;
  longint    drift_limit;

  // CONFIGURATION MIRROR
  int        gate_lead = 625;
  bit        overlap_allowed;

  // OBSERVATIONS
  int        gates;
  int        gates_disc;
  int        registers;
  int        registers_dereg;
  int        registers_deny;
  int        mpcp_errors;
  int        gate_late;
  int        bursts;
  int        bursts_disc;
  int        overlaps;
  int        disc_collisions;  // discovery bursts placed over another burst
  longint    client_frames;
  longint    client_bytes;
  longint    first_start_block = -1;
  longint    last_end_block;
  int        cw_end_exact;
  int        cw_end_past;
  real       ts_error_worst;
  bit        strict_time;  // fail on a timestamp off localTime at the MAC output
  int        ts_checked;
  bit        gate_seen[256];
  int        reg_llid[256];   // last REGISTER flags per LLID
  int        sd_cycles;
  longint    llid_burst_cycle[256];  // last unicast burst launched per LLID
  int        llid_burst_id[256];  // and its burst, until the line retires it
  int        llid_owner[256];  // ONU named by the latest REGISTER for the LLID
  us_burst_t llid_bursts[256][$];  // latest unicast bursts per LLID, oldest first
  longint    deny_mac;  // DA of the latest REGISTER with the deny flag
  int unsigned disc_start;  // start of the latest discovery GATE, OLT time

  // GRANT AND PAYLOAD LOGS
  // Off unless a test turns them on, because a long run fills them
  bit         log_grants;
  grant_log_t grant_log[256][$];
  disc_log_t  disc_log[$];
  bit         ack_next[256];  // the next GATE of the LLID carries its REGISTER_ACK grant
  longint     payload_from;  // line bits, delimiters arriving in [from, to) count
  longint     payload_to;
  longint     payload_bytes;
  longint     payload_frames;
  int         payload_bursts;
  longint     payload_llid[256];

  // FAULTS
  bit        drop_dereg;  // deregister REGISTERs are lost on the fiber
  int        registers_dropped;
  bit        mpcp_cut_allowed;  // a datapath reset may cut an MPCP frame on the line
  int        mpcp_cut;

  // WRAP CORNERS
  // A grant whose ONU-time span or discovery window runs across 2^32, a burst
  // on the line while localTime wraps, and an RTT taken across the wrap
  int        grants_across_wrap;
  int        bursts_across_wrap;
  int        rtt_across_wrap;

  // PER-LINK EXPECTATIONS
  // With the per-link model enabled, every unicast window of a GATE on the line
  // and every burst that answers one go to it. A window left without a burst
  // is a missed burst.
  typedef struct {
    int unsigned start;      // grant start, ONU time
    longint      end_cycle;  // window end at the OLT, from the fiber
  } window_t;

  window_t   windows[256][$];
  int        open_windows;
  us_burst_c pending[$];  // bursts on the fiber, counted once their delimiter arrives
  int        drop_gates[256];  // unicast GATEs of the LLID lost on the fiber
  int        gates_dropped;
  int        fault_plan[256][$];  // faults for the LLID's next bursts that can take them
  int        fault_permille;  // chance of a random fault in any other burst
  int        fault_kinds[$];
  int        faults_applied[FAULT_KINDS];
  int        unmatched_bursts;  // unicast bursts that answer no window
  int        ambiguous_bursts;  // bursts arriving too close to their LLID's DEREG

  // Built here rather than in an initial block, so that the seed that bat_tb
  // sets at time zero cannot be overwritten by it
  rng_c      rng = new(64'h5EED_0003);
  bit        verbose;

  initial begin
    verbose = $test$plusargs("verbose");
    o_rx_data = '0;
    o_rx_sd = 1'b0;
    o_rx1g_data = '0;
    for (int i = 0; i < 256; i++) begin
      reg_llid[i] = -1;
      llid_owner[i] = -1;
    end
  end

  // ONUS

  // Adds an ONU at distance_m metres with random sub-quantum delays each way
  function int add_onu(int distance_m, int links, int laser_on, int laser_off, int sync_time,
                       int timeout, int disc_permille);
    int onu;
    longint one_way;
    onu = bm_dpi_onu_add(ONU_MAC_BASE + 2 * onus, links, laser_on, laser_off, sync_time, timeout,
                         disc_permille, 8, 64'h03FF_FFFF_FFFF_FFFF);
    if (onu != onus) $fatal(1, "ONU model refused ONU %0d", onus);
    // 5 us per km each way, 312.5 TQ per km
    one_way = longint'(distance_m) * 165 * 3125 / 10000;
    ds_delay[onu] = one_way + rng.range(0, TQ_LINE_BITS - 1);
    us_delay[onu] = one_way + rng.range(0, TQ_LINE_BITS - 1);
    due[onu] = 64'h7FFF_FFFF_FFFF_FFFF;
    onus++;
    return onu;
  endfunction

  // Adds an ONU that sends at 1.25 Gb/s. With fec_capable its REGISTER_REQ
  // goes out as an FEC frame; every 1G ONU sends with FEC when its REGISTER
  // asks for it.
  function int add_onu_1g(int distance_m, int links, int laser_on, int laser_off, int sync_time,
                          int timeout, int disc_permille, bit fec_capable = 1'b0);
    int onu;
    longint one_way;
    onu = bm_dpi_onu_add_1g(ONU_MAC_BASE + 2 * onus, links, laser_on, laser_off, sync_time, timeout,
                            disc_permille, 8, int'(fec_capable));
    if (onu != onus) $fatal(1, "ONU model refused ONU %0d", onus);
    one_way = longint'(distance_m) * 165 * 3125 / 10000;
    ds_delay[onu] = one_way + rng.range(0, TQ_LINE_BITS - 1);
    us_delay[onu] = one_way + rng.range(0, TQ_LINE_BITS - 1);
    due[onu] = 64'h7FFF_FFFF_FFFF_FFFF;
    onu_1g[onu] = 1'b1;
    onus++;
    return onu;
  endfunction

  // Sets one ONU's fiber to exact delays, in line bits
  function void set_fiber(int onu, longint ds_bits, longint us_bits);
    ds_delay[onu] = ds_bits;
    us_delay[onu] = us_bits;
  endfunction

  // localTime in TQ at an OLT line bit, modulo 2^32
  function automatic int unsigned olt_tq(longint line_bit);
    longint whole;
    whole = (line_bit - i_time_origin * CYCLE_LINE_BITS) / TQ_LINE_BITS;
    return whole[31:0];
  endfunction

  function real fiber_rtt_tq(int onu);
    return real'(ds_delay[onu] + us_delay[onu]) / TQ_LINE_BITS;
  endfunction

  function int onu_of_llid(int llid, output int link);
    for (int onu = 0; onu < onus; onu++)
      for (int l = 0; l < 2; l++)
        if (bm_dpi_onu_link_llid(onu, l) == llid) begin
          link = l;
          return onu;
        end
    link = -1;
    return -1;
  endfunction

  function void refresh_due(int onu);
    due[onu] = bm_dpi_onu_due(onu);
    due_dirty = 1'b1;
  endfunction

  // DOWNSTREAM

  function automatic int be16(bit [479:0] frame, int offset);
    return int'({frame[8*offset+:8], frame[8*(offset+1)+:8]});
  endfunction

  function automatic int unsigned be32(bit [479:0] frame, int offset);
    return {frame[8*offset+:8], frame[8*(offset+1)+:8], frame[8*(offset+2)+:8], frame[8*(offset+3)+:8]};
  endfunction

  function void deliver(longint arrival, int onu, int llid, bit [479:0] frame);
    delivery_t entry;
    int position;
    entry.arrival = arrival;
    entry.onu = onu;
    entry.llid = llid;
    entry.frame = frame;
    position = deliveries.size();
    while (position > 0 && deliveries[position-1].arrival > arrival) position--;
    deliveries.insert(position, entry);
  endfunction

  // Timestamp against localTime at the PMA less Lds, in TQ
  function void check_timestamp(longint s_bit, int unsigned ts);
    real exact, error;
    longint whole;
    int unsigned whole_tq;
    exact = real'(s_bit - i_time_origin * CYCLE_LINE_BITS) / TQ_LINE_BITS - LDS_TQ;
    whole = longint'($floor(exact));
    whole_tq = whole[31:0];
    error = real'(int'(ts - whole_tq)) - (exact - real'(whole));
    if ((error < 0.0 ? -error : error) > (ts_error_worst < 0.0 ? -ts_error_worst : ts_error_worst))
      ts_error_worst = error;
    ts_checked++;
    if (strict_time && (error > 0.41 || error < -0.41)) begin
      mpcp_errors++;
      $error("MPCP timestamp %0d is %0.2f TQ from localTime at the MAC output", ts, error);
    end
  endfunction

  function void log_gate(longint s_bit, int llid, int unsigned ts, int count, bit [479:0] frame);
    grant_log_t entry;
    disc_log_t disc;
    if (llid == LLID_BCAST) begin
      disc.ts = ts;
      disc.start = be32(frame, 21);
      disc.len = be16(frame, 25);
      disc.flags = frame[8*20+:8];
      disc.sync_time = be16(frame, 27);
      disc_log.push_back(disc);
      return;
    end
    if (llid > 255) return;
    for (int g = 0; g < count && g < 4; g++) begin
      entry = '{default: 0};
      entry.gate_cycle = s_bit / CYCLE_LINE_BITS;
      entry.ts = ts;
      entry.start = be32(frame, 21 + 6 * g);
      entry.len = be16(frame, 25 + 6 * g);
      entry.index = g;
      entry.ack = ack_next[llid];
      entry.report = -1;
      grant_log[llid].push_back(entry);
    end
    ack_next[llid] = 1'b0;
  endfunction

  // The burst that used a logged grant, matched by its start time
  function void log_burst(int llid, int id, longint bd_bit);
    int unsigned start;
    int frame_id;
    start = bm_dpi_burst_info(id, BI_GRANT_START);
    for (int i = grant_log[llid].size() - 1; i >= 0 && i >= grant_log[llid].size() - 64; i--) begin
      if (grant_log[llid][i].used || grant_log[llid][i].start != start) continue;
      grant_log[llid][i].used = 1'b1;
      grant_log[llid][i].bd_cycle = bd_bit / CYCLE_LINE_BITS;
      grant_log[llid][i].frames = bm_dpi_burst_info(id, BI_FRAMES);
      grant_log[llid][i].report = bm_dpi_burst_info(id, BI_REPORT);
      for (int f = 0; f < grant_log[llid][i].frames; f++) begin
        frame_id = bm_dpi_burst_frame(id, f);
        grant_log[llid][i].bytes += bm_dpi_frame_len(frame_id) + 4;
        grant_log[llid][i].units += bm_dpi_frame_len(frame_id) + 24;
      end
      return;
    end
  endfunction

  function void count_payload(int id, longint bd_bit);
    int frames, llid, bytes;
    if (bd_bit < payload_from || bd_bit >= payload_to) return;
    frames = bm_dpi_burst_info(id, BI_FRAMES);
    llid = bm_dpi_burst_info(id, BI_LLID);
    for (int f = 0; f < frames; f++) begin
      bytes = bm_dpi_frame_len(bm_dpi_burst_frame(id, f)) + 4;
      payload_bytes += bytes;
      if (llid < 256) payload_llid[llid] += bytes;
    end
    payload_frames += frames;
    payload_bursts++;
  endfunction

  function void mpcp_frame(longint s_bit, int llid, int flags, int len);
    bit [479:0] frame;
    int opcode, count, onu;
    int unsigned ts, start, grant_start, grant_end;
    bm_dpi_ds_mpcp(frame);
    opcode = be16(frame, 14);
    ts = be32(frame, 16);
    if (!flags[DF_PREAMBLE] || !flags[DF_CRC8] || !flags[DF_FCS] || flags[DF_ERROR] || len != 60) begin
      if (mpcp_cut_allowed) begin
        mpcp_cut++;
        return;
      end
      mpcp_errors++;
      $error("MPCP frame with opcode %0d for LLID 0x%04h is damaged (flags 0x%02h, %0d bytes)", opcode, llid,
             flags, len);
      return;
    end
    if (flags[DF_SLOT] || ((s_bit % 66) != 0)) begin
      mpcp_errors++;
      $error("MPCP frame does not start at byte 0 of slot 0");
    end
    check_timestamp(s_bit, ts);
    if (verbose)
      $display("%0d: MPCP opcode %0d LLID 0x%04h ts %0d fields %h", i_cycle, opcode, llid, ts, frame[8*20+:80]);

    if (opcode == 2) begin
      gates++;
      count = frame[8*20+:3];
      start = be32(frame, 21);
      if ($signed(start - (ts + gate_lead)) < 0) begin
        gate_late++;
        $error("GATE for LLID 0x%04h starts %0d TQ after its timestamp, lead %0d", llid, start - ts, gate_lead);
      end
      for (int g = 0; g < count && g < 4; g++) begin
        grant_start = be32(frame, 21 + 6 * g);
        grant_end = grant_start + be16(frame, 25 + 6 * g);
        if (llid == LLID_BCAST) grant_end += DISC_SPAN_TQ;
        if (grant_end < grant_start) grants_across_wrap++;
      end
      if (log_grants) log_gate(s_bit, llid, ts, count, frame);
      if (llid == LLID_BCAST) begin
        gates_disc++;
        disc_start = start;
        for (int k = 0; k < onus; k++) deliver(s_bit + ds_delay[k], k, llid, frame);
      end else begin
        // The REGISTER may still be on its way to the ONU, so the owner comes from it
        if (llid < 256) begin
          gate_seen[llid] = 1'b1;
          onu = llid_owner[llid];
        end else begin
          onu = -1;
        end
        if (llid < 256 && mib.enabled) record_windows(s_bit, llid, onu, frame);
        if (llid < 256 && drop_gates[llid] > 0) begin
          drop_gates[llid]--;
          gates_dropped++;
        end else if (onu >= 0) begin
          deliver(s_bit + ds_delay[onu], onu, llid, frame);
        end else begin
          for (int k = 0; k < onus; k++) deliver(s_bit + ds_delay[k], k, llid, frame);
        end
      end
    end else if (opcode == 5) begin
      longint mac;
      registers++;
      mac = {frame[7:0], frame[15:8], frame[23:16], frame[31:24], frame[39:32], frame[47:40]};
      if (llid != LLID_BCAST) begin
        mpcp_errors++;
        $error("REGISTER with LLID 0x%04h in its preamble", llid);
      end
      if (frame[8*22+1]) registers_dereg++;
      if (frame[8*22+2]) begin
        registers_deny++;
        deny_mac = mac;
      end
      if (be16(frame, 20) < 256) begin
        reg_llid[be16(frame, 20)] = frame[8*22+:8];
        if (frame[8*22]) ack_next[be16(frame, 20)] = 1'b1;
      end
      onu = int'((mac - ONU_MAC_BASE) / 2);
      if (mac >= ONU_MAC_BASE && onu < onus) begin
        if (frame[8*22] && be16(frame, 20) < 256) llid_owner[be16(frame, 20)] = onu;
        if (drop_dereg && frame[8*22+1]) registers_dropped++;
        else deliver(s_bit + ds_delay[onu], onu, llid, frame);
      end
    end else begin
      mpcp_errors++;
      $error("downstream MPCP frame with opcode %0d", opcode);
    end
  endfunction

  // The statistics count a client frame two cycles before its last block
  // leaves the MAC. The blocks of a frame leave the MAC back to back and its
  // /S/ block reaches the line Lds later, so the cycle follows from the data
  // blocks between /S/ and the last block, parity blocks left out.
  function automatic longint counted_cycle(longint s_bit, longint end_block, int s_pos);
    longint s_block = s_bit / 66;
    longint distance = end_block - s_block;
    longint data = distance;
    longint rest;
    if (distance > 26 - s_pos) begin
      rest = distance - (26 - s_pos);
      data = distance - 4 * (rest / 31) - (rest % 31 < 4 ? rest % 31 : 4);
    end
    return (s_block - 2 * LDS_CYCLES + data) / 2 - 2;
  endfunction

  function void downstream(longint cycle, bit [131:0] word);
    longint s_bit, end_block;
    int llid, len, flags, place;
    bm_dpi_ds_push(cycle, word);
    while (bm_dpi_ds_pop(s_bit, end_block, llid, len, flags, place)) begin
      if (flags[DF_MPCP]) begin
        mpcp_frame(s_bit, llid, flags, len);
        continue;
      end
      sb.ds_line(llid, flags, len, counted_cycle(s_bit, end_block, place[7:0]));
      client_frames++;
      client_bytes += len + 4;
      if (first_start_block < 0) first_start_block = s_bit / 66;
      last_end_block = end_block;
      if (place[15:8] == 26 && place[23:16] == 7) cw_end_exact++;
      if (place[15:8] == 0 && place[23:16] == 0) cw_end_past++;
    end
  endfunction

  // UPSTREAM

  function void launch(int onu, int id, longint start);
    longint at, bd_bit, end_bit;
    int placed_over, llid, frames;
    int unsigned ts;
    bit disc, rate_1g;
    us_burst_t entry;
    at = start + us_delay[onu];
    llid = bm_dpi_burst_info(id, BI_LLID);
    disc = bm_dpi_burst_info(id, BI_DISC) != 0;
    if (!disc && llid < 256 && plans[llid].size() > 0) at = apply_plan(llid, id, at);
    bd_bit = at + bm_dpi_burst_long(id, BL_BD_OFFSET);
    end_bit = at + bm_dpi_burst_long(id, BL_BITS);
    ts = bm_dpi_burst_info(id, BI_TS);
    rate_1g = bm_dpi_burst_info(id, BI_RATE_1G) != 0;
    if (rate_1g) fault_1g(id, disc ? -1 : llid);
    else if (!disc) block_fault_10g(id, llid);
    if (disc && disc_fault) disc_code_fault(id, rate_1g);
    if (!rate_1g && !disc && llid < 256 && bm_dpi_burst_info(id, BI_MPCP) > 0) measured_rtt[llid] = rtt_of(bd_bit, ts);
    if (olt_tq(end_bit) < olt_tq(bd_bit)) bursts_across_wrap++;
    if (olt_tq(bd_bit) < ts) rtt_across_wrap++;
    placed_over = bm_dpi_us_place(id, at);
    if (rate_1g) begin
      bursts_1g++;
      if (!disc && llid < 256 && bm_dpi_burst_info(id, BI_MPCP) > 0) measured_rtt[llid] = rtt1g_of(id, ts);
      if (verbose)
        $display("%0d: 1G burst LLID 0x%04h grant %0d+%0d first start at UI slot %0d (localTime %0.2f TQ, cycle %0d) ts %0d, %0d code-groups",
                 i_cycle, llid, bm_dpi_burst_info(id, BI_GRANT_START), bm_dpi_burst_info(id, BI_GRANT_TQ),
                 start_bit_1g(id) * TQ_UI / TQ_LINE_BITS,
                 real'(start_bit_1g(id) - i_time_origin * CYCLE_LINE_BITS) / TQ_LINE_BITS,
                 start_bit_1g(id) / CYCLE_LINE_BITS, ts, bm_dpi_burst_long(id, BL_UI) / 10);
    end
    if (verbose)
      $display("%0d: burst ONU %0d LLID 0x%04h ts %0d at bit %0d (cycle %0d) blocks %0d", i_cycle, onu,
               bm_dpi_burst_info(id, BI_LLID), bm_dpi_burst_info(id, BI_TS), at, at / CYCLE_LINE_BITS,
               bm_dpi_burst_info(id, BI_BLOCKS));
    bursts++;
    if (disc) bursts_disc++;
    if (placed_over < 0) $fatal(1, "upstream line model is full");
    if (placed_over > 0 && disc) disc_collisions++;
    if (placed_over > 0 && !disc && !overlap_allowed) begin
      overlaps++;
      $error("burst of ONU %0d at line bit %0d overlaps %0d other burst(s)", onu, at, placed_over);
    end
    if (llid < 256) begin
      llid_burst_cycle[llid] = i_cycle;
      llid_burst_id[llid] = id;
      entry.start_bit = at;
      entry.bd_cycle = bd_bit / CYCLE_LINE_BITS;
      entry.end_cycle = end_bit / CYCLE_LINE_BITS + 1;
      entry.report_bytes = bm_dpi_burst_info(id, BI_REPORT);
      llid_bursts[llid].push_back(entry);
      if (llid_bursts[llid].size() > 16) void'(llid_bursts[llid].pop_front());
    end
    frames = bm_dpi_burst_info(id, BI_FRAMES);
    if (rate_1g) begin
      expect_1g(id, llid, disc, entry.bd_cycle, entry.end_cycle);
    end else if (mib.enabled) begin
      if (!disc) plan_burst(id, llid, entry.bd_cycle, entry.end_cycle);
    end else begin
      for (int i = 0; i < frames; i++) begin
        automatic int bytes = bm_dpi_frame_len(bm_dpi_burst_frame(id, i)) + 4;
        if (i == dropped_10g) continue;
        if (bytes < 64 || bytes > 2000) expect_count[bat_pkg::EV_US_CODE_DROP]++;
        else sb.us_expect(llid, bm_dpi_burst_frame(id, i));
      end
    end
    if (log_grants && llid < 256) log_burst(llid, id, bd_bit);
    if (!disc) count_payload(id, bd_bit);
  endfunction

  // PLANNED BURSTS
  // A test can place an LLID's next unicast bursts to the line bit against the
  // OLT's own window, send them without their end delimiter and put symbol
  // errors into their last codeword. The window is rebuilt from the GATE's
  // start, the RTT that the test read from the OLT and the mirrored overheads,
  // so it is exact only while that RTT holds.
  burst_plan_t plans[256][$];
  landing_t    landings[$];
  int          olt_rtt[256];
  int          measured_rtt[256];  // RTT that the latest REPORT or REGISTER_REQ of the LLID gives
  int          olt_laser_on = 32;
  int          olt_sync_time = 50;
  int          olt_win_tol = 2;
  int          olt_laser_on_1g = 32;
  int          olt_sync_time_1g = 54;

  // RTT of a burst's MPCP frames: delimiter arrival less timestamp, rounded
  // down up to 82 line bits past a TQ and up from 83
  function automatic int rtt_of(longint bd_bit, int unsigned ts);
    longint now_tq, ts_tq, difference;
    now_tq = (i_cycle - i_time_origin) * 4 / 5;
    ts_tq = now_tq + longint'($signed(ts - now_tq[31:0]));
    difference = bd_bit - i_time_origin * CYCLE_LINE_BITS - ts_tq * TQ_LINE_BITS;
    return int'((difference + 82) / TQ_LINE_BITS);
  endfunction

  function automatic longint apply_plan(int llid, int id, longint at);
    burst_plan_t plan;
    landing_t land;
    longint origin, now_tq, start_tq, arrival_tq, earliest;
    int unsigned start;
    int used, codewords;
    bit rate_1g;
    plan = plans[llid].pop_front();
    origin = i_time_origin * CYCLE_LINE_BITS;
    now_tq = (i_cycle - i_time_origin) * 4 / 5;
    start = bm_dpi_burst_info(id, BI_GRANT_START);
    start_tq = now_tq + longint'($signed(start - now_tq[31:0]));
    arrival_tq = start_tq + olt_rtt[llid];
    used = bm_dpi_burst_info(id, BI_BLOCKS);
    codewords = (used + 26) / 27;
    rate_1g = bm_dpi_burst_info(id, BI_RATE_1G) != 0;
    if (!rate_1g) begin
      if (plan.drop_ebd) bm_dpi_burst_drop_ebd(id);
      if (plan.errors > 0) corrupt_symbols(id, used, codewords - 1, plan.errors);
      if (plan.ebd_errors > 0 || plan.header_errors > 0)
        damage_end(id, used, codewords, plan.ebd_errors, plan.ebd_sync, plan.header_errors);
    end

    land.llid = llid;
    if (rate_1g) land.expected_bd = origin + (arrival_tq + olt_laser_on_1g + olt_sync_time_1g) * TQ_LINE_BITS;
    else land.expected_bd = origin + (arrival_tq + olt_laser_on + olt_sync_time) * TQ_LINE_BITS;
    land.close = origin + (arrival_tq + bm_dpi_burst_info(id, BI_GRANT_TQ) + olt_win_tol) * TQ_LINE_BITS;
    case (plan.anchor)
      LAND_DELIMITER: at = land.expected_bd + plan.offset - bm_dpi_burst_long(id, BL_BD_OFFSET);
      LAND_END: at = land.close + plan.offset - bm_dpi_burst_long(id, BL_BITS) + 1;
      default: ;
    endcase
    // The line word of this cycle is already out
    earliest = (i_cycle + 1) * CYCLE_LINE_BITS;
    if (at < earliest)
      $fatal(1, "planned burst of LLID %0d would start %0d line bits before the line can take it", llid,
             earliest - at);
    land.bd_bit = at + bm_dpi_burst_long(id, BL_BD_OFFSET);
    plan_discard = rate_1g && (land.bd_bit - land.expected_bd > olt_win_tol * TQ_LINE_BITS ||
                               land.expected_bd - land.bd_bit > olt_win_tol * TQ_LINE_BITS);
    land.last_parity = rate_1g ? at + bm_dpi_burst_long(id, BL_BITS) : at + parity_bit(id, used, codewords - 1, 3);
    land.end_bit = at + bm_dpi_burst_long(id, BL_BITS);
    landings.push_back(land);
    return at;
  endfunction

  // Flips one payload bit in each of count distinct symbols of codeword c,
  // data and parity symbols alike. Sync headers are left alone, so every
  // error is one the decoder must correct.
  function automatic void corrupt_symbols(int id, int used, int c, int count);
    int k = used - 27 * c < 27 ? used - 27 * c : 27;
    int data_symbols = (65 * k + 7) / 8;
    int symbols[$];
    for (int s = 0; s < data_symbols + 32; s++) symbols.push_back(s);
    for (int n = 0; n < count && n < symbols.size(); n++) begin
      int j = rng.range(n, symbols.size() - 1);
      int chosen = symbols[j];
      longint at;
      symbols[j] = symbols[n];
      symbols[n] = chosen;
      if (chosen < data_symbols) begin
        // Stream bit i is block bit 0 at i mod 65 == 0, else block bit i mod 65 + 1
        int last = 8 * chosen + 7 < 65 * k - 1 ? 8 * chosen + 7 : 65 * k - 1;
        int i;
        do i = rng.range(8 * chosen, last); while (i % 65 == 0);
        at = data_bit(id, 27 * c + i / 65) + i % 65 + 1;
      end else begin
        int p = chosen - data_symbols;
        at = parity_bit(id, used, c, p / 8) + 2 + 8 * (p % 8) + rng.range(0, 7);
      end
      bm_dpi_burst_corrupt(id, at);
    end
  endfunction

  // Flips distinct bits of the end delimiter and of the sync headers of the
  // last four parity blocks. Bit 0 of the delimiter is never flipped, because
  // with it the delimiter would read sync header 11 and the parity headers
  // could no longer end a burst whose delimiter is lost.
  function automatic void damage_end(int id, int used, int codewords, int ebd_errors, bit ebd_sync, int header_errors);
    longint ebd = bm_dpi_burst_long(id, BL_BD_OFFSET) + 66 + 66 * (used + 4 * codewords);
    bit flipped[66];
    bit header_flipped[8];
    int count = 0;
    if (ebd_sync && ebd_errors > 0) begin
      flipped[1] = 1'b1;
      bm_dpi_burst_corrupt(id, ebd + 1);
      count++;
    end
    while (count < ebd_errors && count < 65) begin
      int flip = rng.range(2, 65);
      if (flipped[flip]) continue;
      flipped[flip] = 1'b1;
      bm_dpi_burst_corrupt(id, ebd + flip);
      count++;
    end
    count = 0;
    while (count < header_errors && count < 8) begin
      int flip = rng.range(0, 7);
      if (header_flipped[flip]) continue;
      header_flipped[flip] = 1'b1;
      bm_dpi_burst_corrupt(id, parity_bit(id, used, codewords - 1, flip / 2) + flip % 2);
      count++;
    end
  endfunction

  // WINDOWS AND FAULTS

  // Window end at the OLT of a grant starting at ONU time start
  function automatic longint window_end_cycle(int onu, int unsigned start, int length);
    longint now_tq, start_tq, fiber, end_bit;
    now_tq = (i_cycle - i_time_origin) * 4 / 5;
    start_tq = now_tq + longint'($signed(start - now_tq[31:0]));
    fiber = onu >= 0 ? ds_delay[onu] + us_delay[onu] : 12_500 * TQ_LINE_BITS;
    end_bit = i_time_origin * CYCLE_LINE_BITS + (start_tq + LDS_TQ + length) * TQ_LINE_BITS + fiber;
    return end_bit / CYCLE_LINE_BITS;
  endfunction

  function automatic void record_windows(longint s_bit, int llid, int onu, bit [479:0] frame);
    window_t window;
    longint seen = s_bit / CYCLE_LINE_BITS;
    for (int g = 0; g < frame[8*20+:3] && g < 4; g++) begin
      window.start = be32(frame, 21 + 6 * g);
      window.end_cycle = window_end_cycle(onu, window.start, be16(frame, 25 + 6 * g));
      windows[llid].push_back(window);
      open_windows++;
      // A window is counted when it is placed, before its GATE leaves
      void'(mib.add(llid, LINK_GRANTS, 1, seen - 1000, seen + 3));
    end
  endfunction

  // Windows that closed with no burst
  function void close_windows();
    if (open_windows == 0) return;
    for (int llid = 0; llid < 256; llid++)
      while (windows[llid].size() > 0 && windows[llid][0].end_cycle + 400 < i_cycle) begin
        void'(mib.add(llid, LINK_BURST_MISSED, 1, windows[llid][0].end_cycle - 10, windows[llid][0].end_cycle + 80));
        void'(windows[llid].pop_front());
        open_windows--;
      end
  endfunction

  function int llid_windows(int llid);
    return windows[llid].size();
  endfunction

  // A datapath reset forgets every window and every burst on its way
  function void links_reset();
    for (int llid = 0; llid < 256; llid++) begin
      windows[llid].delete();
      drop_gates[llid] = 0;
    end
    open_windows = 0;
    pending.delete();
  endfunction

  // Line bit, from laser on, of data block d and of parity block q of codeword c
  function automatic longint data_bit(int id, int d);
    return bm_dpi_burst_long(id, BL_BD_OFFSET) + 66 + 66 * (d + 4 * (d / 27));
  endfunction

  function automatic longint parity_bit(int id, int used, int c, int q);
    int k = used - 27 * c < 27 ? used - 27 * c : 27;
    return bm_dpi_burst_long(id, BL_BD_OFFSET) + 66 + 66 * (31 * c + k + q);
  endfunction

  // Puts a codeword past correction with 17 to 20 symbol errors in its parity
  function automatic void fail_codeword(int id, int used, int c);
    int symbols[32];
    int errors = rng.range(17, 20);
    for (int i = 0; i < 32; i++) symbols[i] = i;
    for (int i = 0; i < errors; i++) begin
      int j = rng.range(i, 31);
      int chosen = symbols[j];
      symbols[j] = symbols[i];
      symbols[i] = chosen;
      bm_dpi_burst_corrupt(id, parity_bit(id, used, c, chosen / 8) + 2 + 8 * (chosen % 8) + rng.range(0, 7));
    end
  endfunction

  function automatic int frame_blocks(int len);
    return (8 + len + 4 + 1 + 7) / 8;
  endfunction

  // A client frame that no other fault touches
  function automatic bit plain_frame(int id, int index, int min_len);
    int frame = bm_dpi_burst_frame(id, index);
    int len = bm_dpi_frame_len(frame);
    return len >= min_len && len <= 1996 && !mib.fake_mpcp.exists(frame) && !bm_dpi_burst_frame_wrong_llid(id, index);
  endfunction

  // Damages a burst as the LLID's plan or the random rate asks, and hands the
  // burst to the per-link model with the fate of each of its frames
  function automatic void plan_burst(int id, int llid, longint bd_cycle, longint end_cycle);
    us_burst_c burst;
    int used, codewords, nmpcp, frames, position, fault, planned, target, last_blocks, matched;
    int starts[$], lengths[$], candidates[$];
    bit failed[];
    bit normal;

    // The window it answers
    matched = -1;
    for (int w = 0; w < windows[llid].size(); w++)
      if (matched < 0 && windows[llid][w].start == bm_dpi_burst_info(id, BI_GRANT_START)) matched = w;
    if (matched < 0) begin
      unmatched_bursts++;
      return;
    end
    burst = new();
    burst.llid = llid;
    burst.timing.bd_cycle = bd_cycle;
    burst.timing.end_cycle = end_cycle;
    burst.window_end = windows[llid][matched].end_cycle;
    windows[llid].delete(matched);
    open_windows--;

    // MPCP frames of 10 blocks come first, then the client frames
    used = bm_dpi_burst_info(id, BI_BLOCKS);
    codewords = (used + 26) / 27;
    nmpcp = bm_dpi_burst_info(id, BI_MPCP);
    frames = bm_dpi_burst_info(id, BI_FRAMES);
    failed = new[codewords];
    position = 10 * nmpcp;
    for (int i = 0; i < frames; i++) begin
      starts.push_back(position);
      lengths.push_back(bm_dpi_frame_len(bm_dpi_burst_frame(id, i)));
      position += frame_blocks(lengths[i]);
    end
    last_blocks = used - 27 * (codewords - 1);

    // Choose a fault that this burst can take
    normal = nmpcp == 1 && bm_dpi_burst_info(id, BI_MPCP_FIRST) == OPC_REPORT;
    for (int i = 0; i < frames; i++) if (plain_frame(id, i, 60)) candidates.push_back(i);
    fault = FAULT_NONE;
    if (normal) begin
      planned = -1;
      for (int p = 0; p < fault_plan[llid].size(); p++)
        if (planned < 0 && fits(fault_plan[llid][p], candidates.size(), last_blocks)) planned = p;
      if (planned >= 0) begin
        fault = fault_plan[llid][planned];
        fault_plan[llid].delete(planned);
      end
      if (fault == FAULT_NONE && fault_kinds.size() > 0 && rng.chance(fault_permille)) begin
        fault = fault_kinds[rng.range(0, fault_kinds.size() - 1)];
        if (!fits(fault, candidates.size(), last_blocks)) fault = FAULT_NONE;
      end
    end
    faults_applied[fault]++;

    // Apply it
    target = -1;
    case (fault)
      FAULT_FEC_FAIL: begin
        int c = rng.range(0, codewords - 1);
        fail_codeword(id, used, c);
        failed[c] = 1'b1;
      end
      FAULT_CRC8: begin
        target = candidates[rng.range(0, candidates.size() - 1)];
        fail_codeword(id, used, starts[target] / 27);
        failed[starts[target]/27] = 1'b1;
        // The CRC-8 byte is the last byte of the start block
        bm_dpi_burst_corrupt(id, data_bit(id, starts[target]) + 58 + rng.range(0, 7));
      end
      FAULT_FCS: begin
        int block;
        target = candidates[rng.range(0, candidates.size() - 1)];
        // A data bit well inside the frame, so that the descrambler's copies
        // of the error 39 and 58 bits later stay inside it
        block = starts[target] + 1 + rng.range(0, frame_blocks(lengths[target]) - 4);
        fail_codeword(id, used, block / 27);
        failed[block/27] = 1'b1;
        bm_dpi_burst_corrupt(id, data_bit(id, block) + 2 + rng.range(0, 63));
      end
      FAULT_CUT: begin
        bit flipped[66];
        int count = 0;
        longint ebd = bm_dpi_burst_long(id, BL_BD_OFFSET) + 66 + 66 * (used + 4 * codewords);
        // Twelve errors, far past any delimiter tolerance
        while (count < 12) begin
          int flip = rng.range(2, 65);
          if (flipped[flip]) continue;
          flipped[flip] = 1'b1;
          count++;
          bm_dpi_burst_corrupt(id, ebd + flip);
        end
        // The last codeword has at most 20 data blocks, so the receiver ends
        // it at its parity headers and decodes it, and the burst counts as cut
        burst.cut = 1'b1;
      end
      FAULT_CORRECTABLE: begin
        int c = rng.range(0, codewords - 1);
        int k = used - 27 * c < 27 ? used - 27 * c : 27;
        repeat (rng.range(1, 16)) begin
          int block = rng.range(0, k + 3);
          longint at = block < k ? data_bit(id, 27 * c + block) : parity_bit(id, used, c, block - k);
          bm_dpi_burst_corrupt(id, at + 2 + rng.range(0, 63));
        end
      end
      default: ;
    endcase

    // MPCP frames
    for (int j = 0; j < nmpcp; j++) begin
      int opcode = bm_dpi_burst_info(id, j == 0 ? BI_MPCP_FIRST : BI_MPCP_SECOND);
      if (touches_failed(failed, 10 * j, 10)) burst.counters.push_back(LINK_US_FEC_MARKED);
      else if (opcode == OPC_REPORT) burst.counters.push_back(LINK_MPCP_REPORT);
      else if (opcode == OPC_REG_REQ) burst.counters.push_back(LINK_MPCP_REG_REQ);
      else if (opcode == OPC_REG_ACK) burst.counters.push_back(LINK_MPCP_REG_ACK);
      else burst.counters.push_back(LINK_MPCP_DROP);
    end

    // Client frames, under the first check that fails in the order coding,
    // CRC-8, LLID, FCS
    for (int i = 0; i < frames; i++) begin
      int frame = bm_dpi_burst_frame(id, i);
      bit marked = touches_failed(failed, starts[i], frame_blocks(lengths[i]));
      if (lengths[i] + 4 < 64 || lengths[i] + 4 > 2000) burst.counters.push_back(LINK_US_CODE_DROP);
      else if (fault == FAULT_CRC8 && i == target) burst.counters.push_back(LINK_US_CRC8_DROP);
      else if (bm_dpi_burst_frame_wrong_llid(id, i)) burst.counters.push_back(LINK_US_LLID_DROP);
      else if (fault == FAULT_FCS && i == target) burst.counters.push_back(LINK_US_FCS_DROP);
      else if (mib.fake_mpcp.exists(frame)) burst.counters.push_back(marked ? LINK_US_FEC_MARKED : LINK_MPCP_DROP);
      else begin
        burst.frame_ids.push_back(frame);
        burst.frame_marked.push_back(marked);
      end
    end
    pending.push_back(burst);
  endfunction

  // A frame fault needs a plain frame, and a cut needs a short last codeword
  function automatic bit fits(int fault, int plain_frames, int last_blocks);
    if (fault == FAULT_CRC8 || fault == FAULT_FCS) return plain_frames > 0;
    if (fault == FAULT_CUT) return last_blocks <= 20;
    return 1'b1;
  endfunction

  function automatic bit touches_failed(bit failed[], int first, int blocks);
    for (int c = first / 27; c <= (first + blocks - 1) / 27 && c < failed.size(); c++) if (failed[c]) return 1'b1;
    return 1'b0;
  endfunction

  // A burst's delimiter has arrived. Its LLID's state at that moment decides
  // between an accepted burst and one discarded for an inactive LLID.
  function automatic void finish_bursts();
    for (int i = 0; i < pending.size(); i++) begin
      us_burst_c burst = pending[i];
      us_entry_t info;
      longint dereg;
      if (burst.timing.bd_cycle > i_cycle) continue;
      pending.delete(i);
      i--;
      dereg = mib.dereg_cycle[burst.llid];
      if (burst.timing.bd_cycle > dereg - 10 && burst.timing.bd_cycle <= dereg + 10) ambiguous_bursts++;
      if (burst.timing.bd_cycle > dereg) begin
        void'(mib.add(burst.llid, LINK_BURST_DEREG, 1, burst.timing.bd_cycle - 2, burst.timing.bd_cycle + 60));
        continue;
      end
      void'(mib.add(burst.llid, LINK_BURST_OK, 1, burst.timing.bd_cycle - 2, burst.timing.bd_cycle + 60));
      if (burst.cut) void'(mib.add(burst.llid, LINK_BURST_CUT, 1, burst.window_end - 10, burst.window_end + 80));
      foreach (burst.counters[j]) mib.us_event(burst.llid, burst.counters[j], burst.timing);
      foreach (burst.frame_ids[j]) begin
        info = burst.timing;
        info.marked = burst.frame_marked[j];
        sb.us_expect(burst.llid, burst.frame_ids[j], info);
      end
    end
  endfunction

  function void run_onus(longint now);
    int id;
    longint start;
    while (deliveries.size() > 0 && deliveries[0].arrival <= now) begin
      bm_dpi_onu_rx(deliveries[0].onu, deliveries[0].arrival, deliveries[0].llid, deliveries[0].frame);
      refresh_due(deliveries[0].onu);
      void'(deliveries.pop_front());
    end
    if (due_dirty) begin
      next_due = 64'h7FFF_FFFF_FFFF_FFFF;
      for (int k = 0; k < onus; k++) if (due[k] < next_due) next_due = due[k];
      due_dirty = 1'b0;
    end
    if (next_due > now + ONU_LOOKAHEAD) return;
    for (int k = 0; k < onus; k++) begin
      if (due[k] > now + ONU_LOOKAHEAD) continue;
      do begin
        id = bm_dpi_onu_fire(k, now, start);
        if (id >= 0) launch(k, id, start);
      end while (id >= 0);
      refresh_due(k);
    end
  endfunction

  function void drift();
    if (drift_period == 0 || drift_total >= drift_limit) return;
    if (i_cycle % drift_period != 0) return;
    for (int k = 0; k < onus; k++) begin
      ds_delay[k] += drift_step;
      us_delay[k] += drift_step;
    end
    drift_total += drift_step;
  endfunction

  // 1.25 GB/S BURSTS
  int        bursts_1g;
  longint    rate_1g_cycles;
  int        fault_1g_plan[256][$];  // faults for the LLID's next 1G bursts that can take them
  int        fault_1g_permille;
  int        fault_1g_kinds[$];
  int        faults_1g_applied[F1G_CASES];
  int        fault_target = -1;  // client frame of the next planned fault, random when negative
  int        mpcp_dropped;  // MPCP frames that planned faults drop
  int        error_1g_plan[256][$];  // /V/ in the first client frame of the LLID's next FEC bursts
  bit        frame_dropped[BURST_FRAMES_1G];  // fate of the client frames of the latest 1G burst
  bit        frame_marked[BURST_FRAMES_1G];
  int        frame_reason[BURST_FRAMES_1G];  // per-link counter of a dropped frame
  int        dropped_1g;  // client frames that the faults drop, or that are too short
  int        discarded_1g;  // bursts whose first start lands outside the tolerance
  int        cut_bursts_1g;
  bit        cut_check[256];  // 1G frames past the window's limit are expected cut, from olt_rtt
  bit        plan_discard;  // the planned burst just placed lands outside its tolerance
  real       bit_error_ratio;  // UI errors in the 1G bursts of bit_error_llid
  int        bit_error_llid = -1;
  longint    bit_errors_1g;

  // What the 1G faults must count on the port
  longint    expect_count[COUNTERS];
  longint    expect_code_err;
  longint    expect_cw_corr;
  longint    expect_symbols;
  longint    expect_cw_fail;

  function void clear_expect_1g();
    foreach (expect_count[n]) expect_count[n] = 0;
    expect_code_err = 0;
    expect_cw_corr = 0;
    expect_symbols = 0;
    expect_cw_fail = 0;
    dropped_1g = 0;
    discarded_1g = 0;
    cut_bursts_1g = 0;
  endfunction

  // RTT of a 1G burst's MPCP frames: the UI slot of the first UI of the first
  // start less the timestamp, 9 UI past a TQ and fewer rounding down
  function automatic int rtt1g_of(int id, int unsigned ts);
    longint now_tq, ts_tq, slot, start_ui, difference;
    now_tq = (i_cycle - i_time_origin) * 4 / 5;
    ts_tq = now_tq + longint'($signed(ts - now_tq[31:0]));
    start_ui = bm_dpi_burst_long(id, BL_BD_OFFSET) / TQ_LINE_BITS * TQ_UI;
    slot = bm_dpi_us1g_slot(id, start_ui);
    difference = slot - i_time_origin * CYCLE_UI - ts_tq * TQ_UI;
    return int'((difference + 10) / TQ_UI);
  endfunction

  // Arrival of the first UI of a 1G burst's first start, in OLT line bits
  function automatic longint start_bit_1g(int id);
    longint start_ui = bm_dpi_burst_long(id, BL_BD_OFFSET) / TQ_LINE_BITS * TQ_UI;
    return bm_dpi_us1g_slot(id, start_ui) * TQ_LINE_BITS / TQ_UI;
  endfunction

  function automatic bit fits_1g(int fault, bit fec);
    if (fault == F1G_SYMBOLS || fault == F1G_FAIL) return fec;
    if (fault == F1G_PARITY_VIOLATION || fault == F1G_PARITY_DISPARITY) return fec;
    if (fault == F1G_COMMA_EVEN) return fec;
    if (fault == F1G_K28_5 || fault == F1G_V_START || fault == F1G_SPECIAL) return !fec;
    return 1'b1;
  endfunction

  // Sends /V/ at code-group pos, in the column of the running disparity, and
  // returns whether it was placed. In an FEC frame it stands for 0x00, which
  // the decoder corrects unless the byte was 0x00.
  function automatic bit send_v_at(int id, int pos, bit fec, bit decoded);
    int value = bm_dpi_burst1g_symbol(id, pos);
    if (!bm_dpi_burst1g_fault(id, pos, G1_SPECIAL, 8'hFE)) return 1'b0;
    if (fec && decoded && value[7:0] != 0) begin
      expect_cw_corr++;
      expect_symbols++;
    end
    return 1'b1;
  endfunction

  // Sends /V/ in place of byte b of a frame
  function automatic void send_v(int id, int index, int b, bit fec, bit decoded);
    void'(send_v_at(id, byte_pos(id, index, b), fec, decoded));
  endfunction

  // Code-group position of byte b (preamble byte 1 is byte 0) and of parity
  // byte q of block j of frame index
  function automatic int byte_pos(int id, int index, int b);
    return bm_dpi_burst1g_frame(id, index, BF_START) + 1 + b;
  endfunction

  function automatic int parity_pos(int id, int index, int j, int q);
    int m = bm_dpi_burst1g_frame(id, index, BF_LEN) + 7;
    return bm_dpi_burst1g_frame(id, index, BF_START) + m + 3 + 16 * j + q;
  endfunction

  // Picks count distinct symbols of block j, data and parity, leaving out
  // preamble bytes 1 to 4, which the receiver takes as known
  function automatic void pick_symbols(int id, int index, int j, int count, bit parity_only, output int positions[$]);
    int m = bm_dpi_burst1g_frame(id, index, BF_LEN) + 7;
    int k = m - 239 * j < 239 ? m - 239 * j : 239;
    int pool[$];
    positions.delete();
    if (!parity_only)
      for (int s = (j == 0 ? 4 : 0); s < k; s++) pool.push_back(byte_pos(id, index, 239 * j + s));
    for (int q = 0; q < 16; q++) pool.push_back(parity_pos(id, index, j, q));
    for (int n = 0; n < count && pool.size() > 0; n++) begin
      int pick = rng.range(0, pool.size() - 1);
      positions.push_back(pool[pick]);
      pool.delete(pick);
    end
  endfunction

  // Whether the reference decoder gives up on block j with the symbols at
  // positions replaced by values
  function automatic bit block_fails(int id, int index, int j, int positions[$], int values[$]);
    bit [2039:0] received, corrected;
    int m = bm_dpi_burst1g_frame(id, index, BF_LEN) + 7;
    int k = m - 239 * j < 239 ? m - 239 * j : 239;
    received = '0;
    for (int s = 0; s < k; s++) received[8*s+:8] = 8'(bm_dpi_burst1g_symbol(id, byte_pos(id, index, 239 * j + s)));
    for (int q = 0; q < 16; q++) received[8*(k+q)+:8] = 8'(bm_dpi_burst1g_symbol(id, parity_pos(id, index, j, q)));
    foreach (positions[n])
      for (int s = 0; s < k + 16; s++)
        if ((s < k ? byte_pos(id, index, 239 * j + s) : parity_pos(id, index, j, s - k)) == positions[n])
          received[8*s+:8] = 8'(values[n]);
    return bm_dpi_rs1g_decode(k, received, corrected) < 0;
  endfunction

  // Damages one client frame of a 1G burst as the LLID's plan or the random
  // rate asks, and notes the fate of each client frame and what the port
  // counters must count
  function automatic void fault_1g(int id, int llid);
    int nmpcp, frames, fault, planned, target, index, len, start, pos, value, j, blocks;
    int candidates[$], positions[$], values[$];
    bit fec;
    foreach (frame_dropped[i]) begin
      frame_dropped[i] = 1'b0;
      frame_marked[i]  = 1'b0;
    end
    if (llid < 0 || llid > 255) return;
    nmpcp = bm_dpi_burst_info(id, BI_MPCP);
    frames = bm_dpi_burst_info(id, BI_FRAMES);
    fec = bm_dpi_burst_info(id, BI_FEC) != 0;

    // A frame under 64 or over 2,000 bytes with FCS is bad
    for (int i = 0; i < frames && i < BURST_FRAMES_1G; i++) begin
      int bytes = bm_dpi_frame_len(bm_dpi_burst_frame(id, i)) + 4;
      if ((bytes < 64 || bytes > 2000) && !bm_dpi_burst_frame_wrong_llid(id, i)) begin
        frame_dropped[i] = 1'b1;
        frame_reason[i] = LINK_US_CODE_DROP;
        expect_count[bat_pkg::EV_US_CODE_DROP]++;
        dropped_1g++;
      end
    end
    if (llid == bit_error_llid && bit_error_ratio > 0.0)
      bit_errors_1g += bm_dpi_burst1g_bit_errors(id, bm_dpi_burst1g_frame(id, 0, BF_START), bit_error_ratio,
                                                 longint'(rng.next()));
    for (int i = 0; i < frames; i++)
      if (!bm_dpi_burst_frame_wrong_llid(id, i) && bm_dpi_frame_len(bm_dpi_burst_frame(id, i)) >= 60)
        candidates.push_back(i);
    if (candidates.size() == 0) return;
    if (fec && error_1g_plan[llid].size() > 0) begin
      error_propagation_1g(id, candidates[0], error_1g_plan[llid].pop_front());
      return;
    end

    fault = F1G_NONE;
    planned = -1;
    for (int p = 0; p < fault_1g_plan[llid].size(); p++)
      if (planned < 0 && fits_1g(fault_1g_plan[llid][p], fec)) planned = p;
    if (planned >= 0) begin
      fault = fault_1g_plan[llid][planned];
      fault_1g_plan[llid].delete(planned);
    end
    if (fault == F1G_NONE && fault_1g_kinds.size() > 0 && rng.chance(fault_1g_permille)) begin
      fault = fault_1g_kinds[rng.range(0, fault_1g_kinds.size() - 1)];
      if (!fits_1g(fault, fec)) fault = F1G_NONE;
    end
    faults_1g_applied[fault]++;
    if (fault == F1G_NONE) return;

    target = candidates[rng.range(0, candidates.size() - 1)];
    if (fault_target >= 0 && fault_target < frames) target = fault_target;
    fault_target = -1;
    index = nmpcp + target;
    len = bm_dpi_burst1g_frame(id, index, BF_LEN);
    start = bm_dpi_burst1g_frame(id, index, BF_START);
    blocks = (len + 7 + 238) / 239;
    case (fault)
      F1G_VIOLATION: begin
        pos = byte_pos(id, index, 7 + rng.range(0, len - 1));
        value = bm_dpi_burst1g_symbol(id, pos);
        void'(bm_dpi_burst1g_fault(id, pos, G1_VIOLATION, 0));
        expect_code_err++;
        // A code violation stands for 0x00, so in an FEC frame it is a
        // symbol error unless the byte was 0x00
        if (fec && value != 0) begin
          expect_cw_corr++;
          expect_symbols++;
        end else if (!fec) begin
          frame_dropped[target] = 1'b1;
          frame_reason[target] = LINK_US_CODE_DROP;
          expect_count[bat_pkg::EV_US_CODE_DROP]++;
        end
      end
      F1G_DISPARITY: begin
        int tries = 0;
        do begin
          pos = byte_pos(id, index, 7 + rng.range(0, len - 1));
          tries++;
        end while (!bm_dpi_burst1g_fault(id, pos, G1_DISPARITY, 0) && tries < 100);
        if (tries < 100) begin
          expect_code_err++;
          if (!fec) begin
            frame_dropped[target] = 1'b1;
            frame_reason[target] = LINK_US_CODE_DROP;
            expect_count[bat_pkg::EV_US_CODE_DROP]++;
          end
        end
      end
      F1G_CRC8: begin
        pos = byte_pos(id, index, 6);
        value = bm_dpi_burst1g_symbol(id, pos) ^ (1 << rng.range(0, 7));
        void'(bm_dpi_burst1g_fault(id, pos, G1_BYTE, value));
        frame_dropped[target] = 1'b1;
        frame_reason[target] = LINK_US_CRC8_DROP;
        expect_count[bat_pkg::EV_US_CRC8_DROP]++;
      end
      F1G_FCS: begin
        // Past the EtherType, so that the frame stays a client frame
        pos = byte_pos(id, index, 7 + rng.range(14, len - 1));
        value = bm_dpi_burst1g_symbol(id, pos) ^ (1 << rng.range(0, 7));
        void'(bm_dpi_burst1g_fault(id, pos, G1_BYTE, value));
        frame_dropped[target] = 1'b1;
        frame_reason[target] = LINK_US_FCS_DROP;
        expect_count[bat_pkg::EV_US_FCS_DROP]++;
      end
      F1G_SYMBOLS: begin
        int count = rng.range(1, 8);
        j = rng.range(0, blocks - 1);
        pick_symbols(id, index, j, count, 1'b0, positions);
        foreach (positions[n])
          void'(bm_dpi_burst1g_fault(id, positions[n], G1_LINE,
                                     bm_dpi_burst1g_symbol(id, positions[n]) ^ rng.range(1, 255)));
        expect_cw_corr++;
        expect_symbols += positions.size();
      end
      F1G_FAIL: begin
        int tries = 0;
        bit found = 1'b0;
        j = rng.range(0, blocks - 1);
        while (!found && tries < 20) begin
          pick_symbols(id, index, j, rng.range(9, 12), 1'b1, positions);
          values.delete();
          foreach (positions[n]) values.push_back(bm_dpi_burst1g_symbol(id, positions[n]) ^ rng.range(1, 255));
          found = block_fails(id, index, j, positions, values);
          tries++;
        end
        if (found) begin
          foreach (positions[n]) void'(bm_dpi_burst1g_fault(id, positions[n], G1_LINE, values[n]));
          expect_cw_fail++;
          frame_marked[target] = 1'b1;
          expect_count[bat_pkg::EV_US_FEC_MARKED]++;
        end
      end
      F1G_K28_5: begin
        // An even position inside the frame's data ends it early
        pos = start + 8 + 2 * rng.range(0, (len - 1) / 2);
        void'(bm_dpi_burst1g_fault(id, pos, G1_SPECIAL, 8'hBC));
        frame_dropped[target] = 1'b1;
        frame_reason[target] = LINK_US_CODE_DROP;
        expect_count[bat_pkg::EV_US_CODE_DROP]++;
      end
      F1G_V_DATA, F1G_V_PREAMBLE, F1G_V_START, F1G_V_LAST: begin
        // Byte 0 is preamble byte 1, so DA is byte 7 and the last FCS byte 6 + len.
        // A start that loses preamble byte 1 to 4 is no start, and its bytes
        // make an orphan run that no decoder sees.
        int b = fault == F1G_V_DATA ? 7 + rng.range(0, len - 2) :
                fault == F1G_V_PREAMBLE ? rng.range(4, 6) :
                fault == F1G_V_START ? rng.range(0, 3) : 6 + len;
        send_v(id, index, b, fec, fault != F1G_V_START);
        frame_dropped[target] = 1'b1;
        frame_reason[target] = LINK_US_CODE_DROP;
        expect_count[bat_pkg::EV_US_CODE_DROP]++;
      end
      F1G_V_REPORT: begin
        int report = -1;
        for (int j = 0; j < nmpcp; j++)
          if (bm_dpi_burst_info(id, j == 0 ? BI_MPCP_FIRST : j == 1 ? BI_MPCP_SECOND : BI_MPCP_THIRD) == OPC_REPORT)
            report = j;
        if (report < 0) $fatal(1, "a 1G burst planned for a /V/ in its REPORT carries none");
        send_v(id, report, 7 + rng.range(0, 63), fec, 1'b1);
        mpcp_dropped++;
        expect_count[bat_pkg::EV_US_CODE_DROP]++;
      end
      F1G_PARITY_VIOLATION: begin
        // A code violation stands for 0x00
        pos = parity_pos(id, index, rng.range(0, blocks - 1), rng.range(0, 15));
        value = bm_dpi_burst1g_symbol(id, pos);
        void'(bm_dpi_burst1g_fault(id, pos, G1_VIOLATION, 0));
        expect_code_err++;
        if (value[7:0] != 0) begin
          expect_cw_corr++;
          expect_symbols++;
        end
      end
      F1G_PARITY_DISPARITY: begin
        // A disparity error stands for its own byte, so the decoder has nothing to correct
        int tries = 0;
        do begin
          pos = parity_pos(id, index, rng.range(0, blocks - 1), rng.range(0, 15));
          tries++;
        end while (!bm_dpi_burst1g_fault(id, pos, G1_DISPARITY, 0) && tries < 100);
        if (tries < 100) expect_code_err++;
      end
      F1G_SPECIAL: begin
        int specials[3] = '{8'hFB, 8'h5C, 8'hF7};
        pos = byte_pos(id, index, 7 + rng.range(0, len - 1));
        void'(bm_dpi_burst1g_fault(id, pos, G1_SPECIAL, specials[rng.range(0, 2)]));
        frame_dropped[target] = 1'b1;
        frame_reason[target] = LINK_US_CODE_DROP;
        expect_count[bat_pkg::EV_US_CODE_DROP]++;
      end
      F1G_COMMA_ODD, F1G_COMMA_EVEN: begin
        // A K28.5 at an odd position is invalid, and one at an even position
        // ends only a plain frame. In an FEC frame either stands for 0x00.
        pos = fault == F1G_COMMA_ODD ? start + 9 + 2 * rng.range(0, (len - 2) / 2) :
                                       start + 8 + 2 * rng.range(0, (len - 1) / 2);
        value = bm_dpi_burst1g_symbol(id, pos);
        void'(bm_dpi_burst1g_fault(id, pos, G1_SPECIAL, 8'hBC));
        if (fault == F1G_COMMA_ODD) expect_code_err++;
        if (!fec) begin
          frame_dropped[target] = 1'b1;
          frame_reason[target] = LINK_US_CODE_DROP;
          expect_count[bat_pkg::EV_US_CODE_DROP]++;
        end else if (value[7:0] != 0) begin
          expect_cw_corr++;
          expect_symbols++;
        end
      end
      default: ;
    endcase
    if (frame_dropped[target]) dropped_1g++;
  endfunction

  // Sends one code-group of client frame target of an FEC burst as /V/: its
  // parity byte at, or with at negative a byte in the middle of its data.
  function automatic void error_propagation_1g(int id, int target, int at);
    int index = bm_dpi_burst_info(id, BI_MPCP) + target;
    int len = bm_dpi_burst1g_frame(id, index, BF_LEN);
    int pos;
    if (at < 0) pos = byte_pos(id, index, 7 + len / 2);
    else pos = parity_pos(id, index, at / 16, at % 16);
    if (at >= 16 * ((len + 7 + 238) / 239) || !send_v_at(id, pos, 1'b1, 1'b1)) begin
      $error("/V/ at %0d not placed in a frame of %0d bytes", at, len);
      return;
    end
    frame_dropped[target] = 1'b1;
    frame_reason[target] = LINK_US_CODE_DROP;
    expect_count[bat_pkg::EV_US_CODE_DROP]++;
    dropped_1g++;
  endfunction

  // 10G BLOCK FAULTS
  // The LLID's next unicast burst with client frames carries a block that the
  // ONU puts in place of one of a frame's blocks, before its scrambler and FEC
  // encoder, so the decoder passes it on as sent. Its line is built again, so
  // no other damage may come before it.
  int block_plan[256][$];
  int blocks_applied[BLK_KINDS];
  int dropped_10g = -1;  // client frame of the latest 10G burst that its fault drops

  // The REGISTER_REQ of the next discovery burst carries a /V/ at 1G or an
  // error block at 10G. Only in a plain frame does the /V/ count a collision.
  bit disc_fault;
  int disc_faulted;

  function automatic void disc_code_fault(int id, bit rate_1g);
    longint pl;
    int sh, block;
    disc_fault = 1'b0;
    disc_faulted++;
    expect_count[bat_pkg::EV_US_CODE_DROP]++;
    if (rate_1g) begin
      bit fec = bm_dpi_burst_info(id, BI_FEC) != 0;
      send_v(id, 0, 7 + rng.range(0, 63), fec, 1'b1);
      if (!fec) expect_count[bat_pkg::EV_COLLISION]++;
      return;
    end
    block = rng.range(1, 8);
    pl = bm_dpi_burst_block(id, block, sh);
    if (bm_dpi_block_kinds(sh, pl) != (1 << CH_DATA)) $fatal(1, "block %0d of a REGISTER_REQ is not data", block);
    pl = 64'h1E;
    for (int lane = 0; lane < 8; lane++) pl |= 64'h1E << (8 + 7 * lane);
    if (!bm_dpi_burst_block_set(id, block, 1, pl)) $fatal(1, "10G discovery burst %0d refused a block fault", id);
  endfunction

  function automatic void block_fault_10g(int id, int llid);
    int kind, nmpcp, frames, target, position, block, sh, kinds, report, length;
    longint pl;
    bit last, bad;
    int starts[$], candidates[$];
    dropped_10g = -1;
    if (llid < 0 || llid > 255 || block_plan[llid].size() == 0) return;
    nmpcp = bm_dpi_burst_info(id, BI_MPCP);
    frames = bm_dpi_burst_info(id, BI_FRAMES);
    if (frames == 0 || nmpcp == 0) return;
    kind = block_plan[llid].pop_front();

    // MPCP frames of 10 blocks come first, then the client frames
    position = 10 * nmpcp;
    for (int i = 0; i < frames; i++) begin
      length = bm_dpi_frame_len(bm_dpi_burst_frame(id, i));
      starts.push_back(position);
      if (length >= 60) candidates.push_back(i);
      position += frame_blocks(length);
    end
    if (candidates.size() == 0) $fatal(1, "a 10G burst planned for a block fault has no frame of 64 bytes");
    target = candidates[rng.range(0, candidates.size() - 1)];
    if (fault_target >= 0 && fault_target < frames) target = fault_target;
    fault_target = -1;
    length = bm_dpi_frame_len(bm_dpi_burst_frame(id, target));
    if (kind >= BLK_START_RUN) begin
      run_drops = start_run_fault(id, kind, starts[target], frame_blocks(length));
      blocks_applied[kind]++;
      dropped_10g = target;
      expect_count[bat_pkg::EV_US_CODE_DROP] += run_drops;
      return;
    end

    // The REPORT is the last MPCP frame, its data blocks 1 to 8
    last = kind == BLK_ERROR_LAST || kind == BLK_TYPE_LAST || kind == BLK_TERM_CODES;
    report = nmpcp - 1;
    if (kind == BLK_ERROR_REPORT) block = 10 * report + rng.range(1, 8);
    else if (last) block = starts[target] + frame_blocks(length) - 1;
    else block = starts[target] + rng.range(1, frame_blocks(length) - 2);
    pl = bm_dpi_burst_block(id, block, sh);
    kinds = bm_dpi_block_kinds(sh, pl);
    if (last ? !kinds[CH_TERM] : kinds != (1 << CH_DATA))
      $fatal(1, "block %0d of a 10G burst is not the block that fault %0d replaces", block, kind);

    if (kind == BLK_TERM_CODES && pl[7:0] != 8'h87)
      $fatal(1, "the /T/ of a 10G frame planned for random codes is not in lane 0");
    sh = 1;
    case (kind)
      BLK_RESERVED_DATA: pl = 64'h1E | (64'h2D << (8 + 7 * rng.range(0, 7)));
      BLK_TERM_CODES: pl = longint'(rng.next() & ~64'hFF) | 64'h87;
      BLK_TYPE_DATA, BLK_TYPE_LAST: pl = longint'(rng.next() & ~64'hFF);
      default: begin
        pl = 64'h1E;
        for (int lane = 0; lane < 8; lane++) pl |= 64'h1E << (8 + 7 * lane);
      end
    endcase

    // Inside a frame the model's receiver takes only data blocks, and a
    // terminate block as the last, whose codes after the /T/ it ignores
    kinds = bm_dpi_block_kinds(sh, pl);
    bad = last ? !kinds[CH_TERM] : kinds != (1 << CH_DATA);
    if (bad == (kind == BLK_TERM_CODES)) $fatal(1, "the model takes block fault %0d the other way", kind);
    if (!bm_dpi_burst_block_set(id, block, sh, pl)) $fatal(1, "10G burst %0d refused a block fault", id);
    blocks_applied[kind]++;
    if (!bad) return;
    if (kind == BLK_ERROR_REPORT) mpcp_dropped++;
    else dropped_10g = target;
    expect_count[bat_pkg::EV_US_CODE_DROP]++;
  endfunction

  // Runs of starts in one frame. Blocks 1 to count - 2 of the frame at block
  // first are replaced, and its /S/ and terminate blocks are kept. Each /S/
  // begins a frame that the next /S/ or an error block ends, and the last one
  // ends at the kept terminate block under 64 bytes, so every /S/ from first
  // on is one coding drop. BLK_START_END replaces the terminate block as
  // well, in the last frame of the burst, so that the burst end cuts the
  // last /S/ frame. Returns the number of drops.
  int run_drops;
  int run_starts;  // /S/ blocks of the carrier as sent, read back
  longint run_last_bit;  // last bit of the carrier's last block, from the burst's first bit

  function automatic int start_run_fault(int id, int kind, int first, int count);
    longint start_pl, error_pl, pl;
    int start_sh, sh, kinds, drops = 1;
    int replaced = kind == BLK_START_END ? count - 1 : count - 2;
    bit start;
    start_pl = bm_dpi_burst_block(id, first, start_sh);
    kinds = bm_dpi_block_kinds(start_sh, start_pl);
    if (!kinds[CH_START]) $fatal(1, "block %0d of 10G burst %0d is not a start", first, id);
    pl = bm_dpi_burst_block(id, first + count - 1, sh);
    kinds = bm_dpi_block_kinds(sh, pl);
    if (!kinds[CH_TERM] || count < 3) $fatal(1, "frame at block %0d of 10G burst %0d has no room for starts", first, id);
    if (kind == BLK_START_END && first + count != bm_dpi_burst_info(id, BI_BLOCKS))
      $fatal(1, "frame at block %0d of 10G burst %0d is not the last of its burst", first, id);
    error_pl = 64'h1E;
    for (int lane = 0; lane < 8; lane++) error_pl |= 64'h1E << (8 + 7 * lane);

    // The block before the kept terminate block is never an error block, so
    // that nothing but a start follows an error block
    for (int offset = 1; offset <= replaced; offset++) begin
      start = kind == BLK_START_RUN || kind == BLK_START_END || offset % 2 == 0;
      if (start) begin
        if (!bm_dpi_burst_block_set(id, first + offset, start_sh, start_pl))
          $fatal(1, "10G burst %0d refused a start at block %0d", id, first + offset);
        drops++;
      end else if (kind == BLK_START_ERROR && offset < count - 2) begin
        if (!bm_dpi_burst_block_set(id, first + offset, 1, error_pl))
          $fatal(1, "10G burst %0d refused an error block at block %0d", id, first + offset);
      end
    end

    // What the ONU now sends
    run_starts = 0;
    for (int block = first; block < first + count; block++) begin
      pl = bm_dpi_burst_block(id, block, sh);
      kinds = bm_dpi_block_kinds(sh, pl);
      if (kinds[CH_START]) run_starts++;
    end
    run_last_bit = data_bit(id, first + count - 1) + 65;
    return drops;
  endfunction

  // Cycle of the OLT whose 1G word holds the last UI of a frame's last
  // code-group, the /T/ of a plain frame or the last parity byte
  function automatic longint last_cycle_1g(int id, int index);
    int len = bm_dpi_burst1g_frame(id, index, BF_LEN);
    int last = bm_dpi_burst1g_frame(id, index, BF_START) + 8 + len;
    if (bm_dpi_burst1g_frame(id, index, BF_FEC)) last = last + 2 + 16 * ((len + 7 + 238) / 239) - 1;
    return bm_dpi_us1g_slot(id, 10 * longint'(last) + 9) / CYCLE_UI;
  endfunction

  // Frames whose last code-group arrives past the window's limit are cut. The
  // window is rebuilt from the grant and the RTT that the test read from the
  // OLT. Every frame of these bursts starts inside the window, because the
  // ONU overruns its grant by less than a frame.
  function automatic void cut_frames_1g(int id, int llid, int nmpcp, int frames);
    longint now_tq, start_tq, limit_slot;
    int unsigned start;
    bit cut = 1'b0;
    now_tq = (i_cycle - i_time_origin) * 4 / 5;
    start = bm_dpi_burst_info(id, BI_GRANT_START);
    start_tq = now_tq + longint'($signed(start - now_tq[31:0]));
    limit_slot = i_time_origin * CYCLE_UI +
        (start_tq + olt_rtt[llid] + bm_dpi_burst_info(id, BI_GRANT_TQ) + olt_win_tol) * TQ_UI;
    for (int i = 0; i < frames && i < BURST_FRAMES_1G; i++) begin
      int index = nmpcp + i;
      int len = bm_dpi_burst1g_frame(id, index, BF_LEN);
      int last = bm_dpi_burst1g_frame(id, index, BF_START) + 8 + len;
      if (bm_dpi_burst1g_frame(id, index, BF_FEC)) last = last + 2 + 16 * ((len + 7 + 238) / 239) - 1;
      if (bm_dpi_us1g_slot(id, 10 * longint'(last)) <= limit_slot) continue;
      if (bm_dpi_us1g_slot(id, 10 * longint'(bm_dpi_burst1g_frame(id, index, BF_START))) > limit_slot)
        $fatal(1, "a cut test burst has a frame starting past its limit");
      if (!frame_dropped[i]) begin
        frame_dropped[i] = 1'b1;
        frame_reason[i] = LINK_US_CODE_DROP;
        expect_count[bat_pkg::EV_US_CODE_DROP]++;
        dropped_1g++;
      end
      cut = 1'b1;
    end
    if (cut) begin
      expect_count[bat_pkg::EV_BURST_CUT]++;
      cut_bursts_1g++;
    end
  endfunction

  // Hands a 1G burst's client frames to the scoreboard, and with the per-link
  // model on, what its frames count. The 1G path stores whole frames, so their
  // events come up to 1,100 cycles after the burst's end.
  function automatic void expect_1g(int id, int llid, bit disc, longint bd_cycle, longint end_cycle);
    us_entry_t info;
    us_burst_c burst;
    int frames = bm_dpi_burst_info(id, BI_FRAMES);
    int nmpcp = bm_dpi_burst_info(id, BI_MPCP);
    int matched = -1;
    if (disc || llid > 255) return;
    info.bd_cycle = bd_cycle;
    info.end_cycle = end_cycle + 1100;

    // A first start outside the tolerance discards the burst and misses its window
    if (plan_discard) begin
      plan_discard = 1'b0;
      expect_count[bat_pkg::EV_BURST_UNEXPECTED]++;
      expect_count[bat_pkg::EV_BURST_MISSED]++;
      discarded_1g++;
      for (int w = 0; w < windows[llid].size(); w++)
        if (windows[llid][w].start == bm_dpi_burst_info(id, BI_GRANT_START)) begin
          windows[llid].delete(w);
          open_windows--;
          break;
        end
      return;
    end
    if (cut_check[llid]) cut_frames_1g(id, llid, nmpcp, frames);
    if (!mib.enabled) begin
      for (int i = 0; i < frames; i++) begin
        if (frame_dropped[i]) continue;
        info.marked = frame_marked[i];
        info.last_cycle = last_cycle_1g(id, nmpcp + i);
        sb.us_expect(llid, bm_dpi_burst_frame(id, i), info);
      end
      return;
    end
    for (int w = 0; w < windows[llid].size(); w++)
      if (matched < 0 && windows[llid][w].start == bm_dpi_burst_info(id, BI_GRANT_START)) matched = w;
    if (matched < 0) begin
      unmatched_bursts++;
      return;
    end
    burst = new();
    burst.llid = llid;
    burst.timing = info;
    burst.window_end = windows[llid][matched].end_cycle;
    windows[llid].delete(matched);
    open_windows--;
    for (int j = 0; j < nmpcp; j++) begin
      int opcode = bm_dpi_burst_info(id, j == 0 ? BI_MPCP_FIRST : j == 1 ? BI_MPCP_SECOND : BI_MPCP_THIRD);
      if (opcode == OPC_REPORT) burst.counters.push_back(LINK_MPCP_REPORT);
      else if (opcode == OPC_REG_REQ) burst.counters.push_back(LINK_MPCP_REG_REQ);
      else if (opcode == OPC_REG_ACK) burst.counters.push_back(LINK_MPCP_REG_ACK);
      else burst.counters.push_back(LINK_MPCP_DROP);
    end
    for (int i = 0; i < frames; i++) begin
      int frame = bm_dpi_burst_frame(id, i);
      if (bm_dpi_burst_frame_wrong_llid(id, i)) burst.counters.push_back(LINK_US_LLID_DROP);
      else if (frame_dropped[i]) burst.counters.push_back(frame_reason[i]);
      else if (mib.fake_mpcp.exists(frame)) burst.counters.push_back(frame_marked[i] ? LINK_US_FEC_MARKED : LINK_MPCP_DROP);
      else begin
        burst.frame_ids.push_back(frame);
        burst.frame_marked.push_back(frame_marked[i]);
      end
    end
    pending.push_back(burst);
  endfunction

  bit rx_reset_seen;

  // The dual-rate receiver drives only the output of the rate it is set to
  always @(posedge i_clk) begin
    bit [131:0] word;
    bit [15:0] word_1g;
    bit sd, sd_1g;
    if (i_tx_on) downstream(i_cycle, i_tx_data);
    drift();
    run_onus((i_cycle + 1) * CYCLE_LINE_BITS);
    bm_dpi_us_word(i_cycle + 1, word, sd);
    bm_dpi_us1g_word(i_cycle + 1, word_1g, sd_1g);
    o_rx_data <= i_rx_rate === 1'b1 ? '0 : word;
    o_rx1g_data <= i_rx_rate === 1'b1 ? word_1g : '0;
    o_rx_sd <= sd;
    if (i_rx_rate === 1'b1) rate_1g_cycles++;
    if (verbose && i_rx_reset === 1'b1 && !rx_reset_seen)
      $display("%0d: receiver reset rises, rate %b, localTime %0.2f TQ", i_cycle, i_rx_rate,
               real'(i_cycle - i_time_origin) * 4 / 5);
    rx_reset_seen <= i_rx_reset === 1'b1;
    if (sd) sd_cycles++;
    if (i_cycle % 512 == 0) bm_dpi_us_retire(i_cycle - 64);
    if (mib.enabled) begin
      finish_bursts();
      if (i_cycle % 16 == 0) close_windows();
    end
  end

endmodule
