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
    input  logic         i_rx_reset
);

  typedef struct {
    longint     arrival;
    int         onu;
    int         llid;
    bit [479:0] frame;
  } delivery_t;

  // A unicast burst as the OLT will see it
  typedef struct {
    longint bd_cycle;      // cycle in which its delimiter reaches the OLT
    longint end_cycle;     // cycle in which its last bit does
    longint report_bytes;  // queued bytes of its REPORT, -1 without one
  } us_burst_t;

  // FIBER
  int        onus;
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

  // Built here rather than in an initial block, so that the seed that bat_tb
  // sets at time zero cannot be overwritten by it
  rng_c      rng = new(64'h5EED_0003);
  bit        verbose;

  initial begin
    verbose = $test$plusargs("verbose");
    o_rx_data = '0;
    o_rx_sd = 1'b0;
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
        if (onu >= 0) deliver(s_bit + ds_delay[onu], onu, llid, frame);
        else for (int k = 0; k < onus; k++) deliver(s_bit + ds_delay[k], k, llid, frame);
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

  function void downstream(longint cycle, bit [131:0] word);
    longint s_bit, end_block;
    int llid, len, flags, place;
    bm_dpi_ds_push(cycle, word);
    while (bm_dpi_ds_pop(s_bit, end_block, llid, len, flags, place)) begin
      if (flags[DF_MPCP]) begin
        mpcp_frame(s_bit, llid, flags, len);
        continue;
      end
      sb.ds_line(llid, flags, len);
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
    bit disc;
    us_burst_t entry;
    at = start + us_delay[onu];
    bd_bit = at + bm_dpi_burst_long(id, BL_BD_OFFSET);
    end_bit = at + bm_dpi_burst_long(id, BL_BITS);
    ts = bm_dpi_burst_info(id, BI_TS);
    if (olt_tq(end_bit) < olt_tq(bd_bit)) bursts_across_wrap++;
    if (olt_tq(bd_bit) < ts) rtt_across_wrap++;
    placed_over = bm_dpi_us_place(id, at);
    disc = bm_dpi_burst_info(id, BI_DISC) != 0;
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
    llid = bm_dpi_burst_info(id, BI_LLID);
    if (llid < 256) begin
      llid_burst_cycle[llid] = i_cycle;
      entry.bd_cycle = bd_bit / CYCLE_LINE_BITS;
      entry.end_cycle = end_bit / CYCLE_LINE_BITS + 1;
      entry.report_bytes = bm_dpi_burst_info(id, BI_REPORT);
      llid_bursts[llid].push_back(entry);
      if (llid_bursts[llid].size() > 16) void'(llid_bursts[llid].pop_front());
    end
    frames = bm_dpi_burst_info(id, BI_FRAMES);
    for (int i = 0; i < frames; i++) sb.us_expect(llid, bm_dpi_burst_frame(id, i));
    if (log_grants && llid < 256) log_burst(llid, id, bd_bit);
    if (!disc) count_payload(id, bd_bit);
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

  always @(posedge i_clk) begin
    bit [131:0] word;
    bit sd;
    if (i_tx_on) downstream(i_cycle, i_tx_data);
    drift();
    run_onus((i_cycle + 1) * CYCLE_LINE_BITS);
    bm_dpi_us_word(i_cycle + 1, word, sd);
    o_rx_data <= word;
    o_rx_sd <= sd;
    if (sd) sd_cycles++;
    if (i_cycle % 512 == 0) bm_dpi_us_retire(i_cycle - 64);
  end

endmodule
