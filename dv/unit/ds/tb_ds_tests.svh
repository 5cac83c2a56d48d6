  // SCENARIO HELPERS
  task automatic wait_cycles(int count);
    repeat (count) @(edge_done);
  endtask

  task automatic release_reset();
    @(edge_done);
    rst_n <= 1'b1;
    @(edge_done);
  endtask

  task automatic pulse_reset(int cycles);
    @(edge_done);
    if (trace) $display("trace %0d: i_rst_n low for %0d cycles from tick %0d", cycle, cycles, tick + 1);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
    @(edge_done);
  endtask

  task automatic load_frames();
    int file;
    int count = 0;
    int first;
    int length;
    int crc;
    int special_count;
    string path = {data_dir, "/ds_frames_fcs.txt"};

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(file, "%d %d %d", special_count, random_count, longest_count) != 3)
      $fatal(1, "%s has no header line", path);
    while ($fscanf(file, "%d %h", length, crc) == 2) begin
      frame_len.push_back(length);
      frame_crc.push_back(crc);
      count++;
    end
    $fclose(file);
    special_first = 0;
    random_first  = special_count;
    longest_first = random_first + random_count;
    if (count != longest_first + longest_count) $fatal(1, "%s lists %0d frames", path, count);

    path = {data_dir, "/ds_frames.hex"};
    if (ds_model_frame_load(path, count, first) != count || first != 0)
      $fatal(1, "the model did not load the %0d frames of %s", count, path);
    for (int i = 0; i < count; i++)
      if (ds_model_frame_len(i) != frame_len[i]) $fatal(1, "frame %0d length differs between files", i);
  endtask

  function automatic client_plan_t frame_plan(int index, logic [7:0] link);
    client_plan_t plan;
    plan.id = index;
    plan.len = frame_len[index];
    plan.crc = frame_crc[index];
    plan.crc_known = 1'b1;
    plan.link = link;
    plan.bcast = 1'b0;
    plan.err_last = 1'b0;
    plan.err_middle = 1'b0;
    plan.link_change = 1'b0;
    plan.underrun_beat = -1;
    plan.underrun_cycles = 0;
    plan.not_before = 0;
    plan.idle_cycles = 0;
    plan.outcome = EXPECT_PASS;
    plan.adaptive = 1'b0;
    plan.base_id = index;
    plan.start_index = -1;
    plan.end_offset = 0;
    plan.end_pos = -1;
    plan.end_byte = -1;
    return plan;
  endfunction

  function automatic int offer_frame(client_plan_t plan);
    plans.push_back(plan);
    client_queue.push_back(plans.size() - 1);
    return plans.size() - 1;
  endfunction

  function automatic int random_index();
    return random_first + (random_next++ % random_count);
  endfunction

  function automatic int longest_index();
    return longest_first + (longest_next++ % longest_count);
  endfunction

  function automatic logic [7:0] registered_link();
    for (int tries = 0; tries < 1000; tries++) begin
      logic [7:0] link = 8'(pick(0, LLID_N - 1));
      if (llid_registered[link]) return link;
    end
    return 8'd0;
  endfunction

  function automatic bit any_link_where(bit registered, bit active);
    for (int i = 0; i < LLID_N; i++) if (llid_registered[i] == registered && llid_active[i] == active) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [7:0] link_where(bit registered, bit active);
    for (int tries = 0; tries < 1000; tries++) begin
      logic [7:0] link = 8'(pick(0, LLID_N - 1));
      if (llid_registered[link] == registered && llid_active[link] == active) return link;
    end
    $fatal(1, "no LLID with registered %b and active %b", registered, active);
    return 8'd0;
  endfunction

  function automatic gate_plan_t make_gate(bit disc, llid_t llid, int count, int first_offset,
                                           gate_outcome_e outcome);
    gate_plan_t gate;
    int offset = first_offset;
    gate.desc = '0;
    gate.desc.disc = disc;
    gate.desc.llid = llid;
    gate.desc.count = 3'(count);
    gate.desc.win_idx = 9'(gate_plans.size());
    gate.desc.rate_1g = 1'b0;
    for (int g = 0; g < GATE_GRANTS_MAX; g++) begin
      gate.offset[g] = 0;
      if (g < count) begin
        gate.desc.grants[g].len = 16'(pick(40, 4000));
        gate.offset[g] = offset;
        offset += int'(gate.desc.grants[g].len) + pick(36, 300);
      end
    end
    gate.not_before = tick + 1;
    gate.outcome = outcome;
    gate.after_reg = -1;
    return gate;
  endfunction

  function automatic int offer_gate(gate_plan_t gate);
    gate_plans.push_back(gate);
    gate_queue.push_back(gate_plans.size() - 1);
    return gate_plans.size() - 1;
  endfunction

  // A GATE for an active LLID whose first start is comfortably beyond the lead
  function automatic int offer_good_gate(longint not_before);
    gate_plan_t gate = make_gate(1'b0, link_where(1'b1, 1'b1), pick(1, GATE_GRANTS_MAX),
                                 int'(cfg.gate_lead) + pick(300, 2000), GATE_SENT);
    gate.not_before = not_before;
    return offer_gate(gate);
  endfunction

  function automatic int offer_register(longint not_before);
    reg_plan_t reg_plan;
    logic [7:0] flags[3] = '{REG_FLAG_REGISTER, REG_FLAG_DEREGISTER, REG_FLAG_DENY};
    reg_plan.desc.mac = {8'h02, 40'(next_random())};
    reg_plan.desc.llid = 8'(pick(0, LLID_N - 1));
    reg_plan.desc.flags = flags[pick(0, 2)];
    reg_plan.desc.pending = 8'(pick(0, 16));
    reg_plan.desc.rate_1g = 1'b0;
    reg_plan.desc.fec = 1'b0;
    reg_plan.not_before = not_before;
    reg_plans.push_back(reg_plan);
    reg_queue.push_back(reg_plans.size() - 1);
    return reg_plans.size() - 1;
  endfunction

  function automatic void register_links(int percent_registered, int percent_extra_active);
    logic [LLID_N-1:0] registered;
    logic [LLID_N-1:0] active;
    for (int i = 0; i < LLID_N; i++) begin
      registered[i] = chance(percent_registered);
      active[i] = registered[i] || chance(percent_extra_active);
    end
    llid_registered <= registered;
    llid_active <= active;
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t value = default_cfg();
    value.olt_mac   = {8'h02, 40'(next_random())};
    value.sync_time = 16'(pick(8, 400));
    value.laser_on  = 16'(pick(8, 80));
    value.laser_off = 16'(pick(8, 80));
    value.gate_lead = 16'(pick(450, 1200));
    return value;
  endfunction

  function automatic bit client_idle();
    return drive_plan < 0 && client_queue.size() == 0;
  endfunction

  function automatic bit descriptors_idle();
    return gate_offered < 0 && gate_queue.size() == 0 && reg_offered < 0 && reg_queue.size() == 0;
  endfunction

  function automatic bit line_settled();
    if (client_expect.size() != 0 || mac_starts.size() != 0 || mac_in_frame) return 1'b0;
    if (gate_done_ptr != gates.size() || reg_sent_ptr != regs.size()) return 1'b0;
    for (int i = 0; i < gates.size(); i++) if (gates[i].done == 1 && !gates[i].seen) return 1'b0;
    for (int i = 0; i < regs.size(); i++) if (!regs[i].seen) return 1'b0;
    return 1'b1;
  endfunction

  // Everything offered has been taken and every expected frame decoded
  task automatic wait_drained(int limit);
    int waited = 0;
    while (!(client_idle() && descriptors_idle() && line_settled())) begin
      @(edge_done);
      if (++waited > limit) begin
        fail($sformatf("not drained after %0d cycles: %0d offers, %0d frames expected, %0d /S/ unmatched",
                       limit, client_queue.size(), client_expect.size(), mac_starts.size()));
        return;
      end
    end
  endtask

  // The event counts since the last reset, and the receiver's own view
  function automatic void check_counts();
    int gate_sent = 0;
    int gate_cancel = 0;
    int reg_sent_count = 0;
    foreach (gates[i]) begin
      if (gates[i].seen) gate_sent++;
      if (gates[i].done == 2) gate_cancel++;
    end
    foreach (regs[i]) if (regs[i].seen) reg_sent_count++;
    evt_expect[EV_DS_GATE_SENT] = gate_sent;
    evt_expect[EV_DS_GATE_CANCEL] = gate_cancel;
    evt_expect[EV_DS_REG_SENT] = reg_sent_count;
    for (int e = 0; e < EV_N; e++)
      if (evt_seen[e] != evt_expect[e])
        fail($sformatf("event %0d pulsed %0d times, expected %0d", e, evt_seen[e], evt_expect[e]));
    if (ds_model_line_stat(LS_CORRECTED) != 0 || ds_model_line_stat(LS_FAILED) != 0)
      fail($sformatf("the receiver corrected %0d and failed %0d codewords of a clean line",
                     ds_model_line_stat(LS_CORRECTED), ds_model_line_stat(LS_FAILED)));
    if (ds_model_line_stat(LS_SYNC_LOSSES) != 0)
      fail($sformatf("the receiver lost codeword sync %0d times", ds_model_line_stat(LS_SYNC_LOSSES)));
    if (sent_events.size() != 0)
      fail($sformatf("%0d per-link frame events without a frame on the line", sent_events.size()));
  endfunction

  task automatic finish_test();
    wait_drained(20000);
    wait_cycles(40);
    check_counts();
    $display("RESULT: %s: events since the last reset: unregistered %0d, oversize %0d, client error %0d, underrun %0d, reset discard %0d, frames %0d, GATEs %0d sent %0d cancelled, REGISTERs %0d",
             test_name, evt_seen[EV_DS_UNREG_DROP], evt_seen[EV_DS_OVERSIZE], evt_seen[EV_DS_CLIENT_ERR],
             evt_seen[EV_DS_UNDERRUN], evt_seen[EV_DS_RESET_DISCARD], evt_seen[EV_DS_FRAME],
             evt_seen[EV_DS_GATE_SENT], evt_seen[EV_DS_GATE_CANCEL], evt_seen[EV_DS_REG_SENT]);
    $display("RESULT: %s: %0d frames decoded, %0d codewords, %0d GATEs and %0d REGISTERs taken since the last reset, %0d frames cut by resets",
             test_name, line_frames, ds_model_line_stat(LS_CODEWORDS), gates.size(), regs.size(), lost_at_reset);
    $display("RESULT: %s: count cycle checked for %0d frames, %0d of them with parity inside",
             test_name, count_checked, count_parity);
    $display("tb_ds: %s finished with %0d errors", test_name, errors);
    $finish;
  endtask

  function automatic void report_displacement();
    $display("RESULT: %s: FEC buffer displacement maximum %0d blocks (the constant base is not stated)",
             test_name, displaced_max);
    if (displaced_max > FEC_BUF_HIGH_WATER)
      fail($sformatf("FEC buffer displacement reached %0d blocks", displaced_max));
  endfunction

  // Each deficit that can stand when something is offered after a long idle stretch
  function automatic void check_deficit_cover(string what);
    string text = "";
    for (int d = 0; d <= CW_PAR; d++) text = {text, $sformatf(" %0d:%0d", d, offer_deficit_cover[d])};
    $display("RESULT: %s: deletion deficit when %s was offered (deficit:count)%s", test_name, what, text);
    for (int d = 0; d <= CW_PAR; d++)
      if (offer_deficit_cover[d] == 0) fail($sformatf("no %s offered with a deficit of %0d", what, d));
    foreach (offer_deficit_cover[d]) offer_deficit_cover[d] = 0;
  endfunction

  // A frame offered first after each reset is discarded up to its TLAST
  function automatic void offer_discarded_frame();
    void'(offer_frame(frame_plan(random_index(), 8'd0)));
  endfunction

  // THROUGHPUT
  task automatic test_throughput();
    real bound;
    real measured;
    real ratio;

    release_reset();
    llid_registered <= '1;
    llid_active <= '1;
    measure = 1'b1;
    check_gap_range = 1'b1;
    offer_discarded_frame();
    for (int i = 1; i < random_count; i++) void'(offer_frame(frame_plan(random_index(), 8'(pick(0, 255)))));
    wait_drained(200000);

    measured = real'(measure_last_bit - measure_first_bit) / real'(PMA_W);
    bound = ds_model_bound_cycles(measure_bytes, measure_frames);
    ratio = 100.0 * bound / measured;
    $display("RESULT: %s: %0d frames, %0d bytes with FCS in %.1f cycles, exact bound %.1f cycles, %.3f%% of the bound",
             test_name, measure_frames, measure_bytes, measured, bound, ratio);
    $display("RESULT: %s: average gap %.3f bytes over %0d gaps", test_name, real'(gap_sum) / real'(gap_count),
             gap_count);
    if (measure_frames < random_count / 2) fail($sformatf("only %0d frames measured", measure_frames));
    if (ratio < 99.9) fail($sformatf("throughput %.3f%% of the bound, below 99.9%%", ratio));
    if (gap_count > 0 && (gap_sum > AVG_GAP_BYTES * gap_count + 8 || gap_sum < AVG_GAP_BYTES * gap_count - 8))
      fail($sformatf("gaps add up to %0d bytes over %0d gaps", gap_sum, gap_count));
    report_displacement();
    finish_test();
  endtask

  // CODEWORD BOUNDARY
  task automatic test_cw_boundary();
    string text = "";
    release_reset();
    llid_registered <= '1;
    llid_active <= '1;
    offer_discarded_frame();
    wait_drained(5000);

    for (int rep = 0; rep < 24; rep++) begin
      int lead_frames = pick(0, 3);
      int base_starts = mac_start_count;
      client_plan_t plan;
      int adaptive;

      for (int i = 0; i < lead_frames; i++) begin
        plan = frame_plan(random_index(), registered_link());
        if (i == 0 && rep % 4 == 3) plan.idle_cycles = pick(1, 20);
        void'(offer_frame(plan));
      end
      plan = frame_plan(longest_index(), registered_link());
      plan.adaptive = 1'b1;
      plan.len = -1;
      plan.id = -1;
      plan.crc_known = 1'b0;
      plan.end_offset = rep % 3 - 1;
      plan.start_index = base_starts + lead_frames;
      adaptive = offer_frame(plan);
      void'(offer_frame(frame_plan(random_index(), registered_link())));

      while (plans[adaptive].len < 0 && errors == 0) @(edge_done);
      if (rep % 2 == 0) void'(offer_good_gate(tick + 1));
      wait_drained(5000);
    end

    for (int offset = 0; offset < 3; offset++)
      text = {text, $sformatf(" %0d:%0d/%0d", offset - 1, adapt_lane_cover[offset][0], adapt_lane_cover[offset][1])};
    $display("RESULT: %s: frames ending at each offset from a codeword end, /S/ in lane 0/4:%s", test_name, text);
    finish_test();
  endtask

  // IDLE STRETCHES ACROSS A CODEWORD BOUNDARY
  task automatic test_idle_cross();
    release_reset();
    llid_registered <= '1;
    llid_active <= '1;
    offer_discarded_frame();
    wait_drained(5000);

    // Each offer waits out an idle stretch of at least 16 cycles, which
    // crosses a codeword boundary, and then a chosen deletion deficit.
    track_offer_deficit = 1;
    for (int rep = 0; rep < 40; rep++) begin
      offer_at_deficit = rep % (CW_PAR + 1);
      void'(offer_good_gate(tick + 16 + pick(0, 31)));
      wait_drained(5000);
    end
    check_deficit_cover("a GATE");

    track_offer_deficit = 2;
    for (int rep = 0; rep < 40; rep++) begin
      client_plan_t plan = frame_plan(longest_index(), registered_link());
      offer_at_deficit = rep % (CW_PAR + 1);
      plan.not_before = tick + 16 + pick(0, 31);
      void'(offer_frame(plan));
      while (client_queue.size() > 0) @(edge_done);
      void'(offer_good_gate(tick + 3));
      wait_drained(5000);
    end
    check_deficit_cover("a maximum frame");
    track_offer_deficit = 0;
    offer_at_deficit = -1;

    report_displacement();
    finish_test();
  endtask

  // MIXED TRAFFIC WITH GATE AND REGISTER
  task automatic offer_mpcp_mix(int count, bit pairs);
    for (int i = 0; i < count && !client_idle(); i++) begin
      int kind = pick(0, 99);
      gate_plan_t gate;
      wait_cycles(pick(20, 400));
      if (kind < 40) begin
        void'(offer_good_gate(tick + 1));
      end else if (kind < 50) begin
        gate = make_gate(1'b1, 8'(pick(0, 255)), 1, int'(cfg.gate_lead) + pick(300, 2000), GATE_SENT);
        void'(offer_gate(gate));
      end else if (kind < 60) begin
        gate = make_gate(1'b0, link_where(1'b1, 1'b1), pick(1, 4), int'(cfg.gate_lead) - pick(1, 400),
                         GATE_CANCEL);
        void'(offer_gate(gate));
      end else if (kind < 67 && any_link_where(1'b0, 1'b0)) begin
        gate = make_gate(1'b0, link_where(1'b0, 1'b0), pick(1, 4), int'(cfg.gate_lead) + pick(300, 2000),
                         GATE_CANCEL);
        void'(offer_gate(gate));
      end else if (kind < 75) begin
        gate = make_gate(1'b0, link_where(1'b1, 1'b1), pick(1, 4), int'(cfg.gate_lead) + pick(0, 4),
                         GATE_EITHER);
        void'(offer_gate(gate));
      end else if (kind < 90 || !pairs) begin
        void'(offer_register(tick + 1));
      end else begin
        while (!descriptors_idle()) @(edge_done);
        gate = make_gate(1'b0, link_where(1'b1, 1'b1), pick(1, 4), int'(cfg.gate_lead) + pick(300, 2000),
                         GATE_SENT);
        gate.after_reg = offer_register(tick + 1);
        void'(offer_gate(gate));
      end
    end
  endtask

  task automatic offer_client_mix(int count);
    for (int i = 0; i < count; i++) begin
      int index = (i % 40 == 5) ? pick(special_first, special_first + 7) : random_index();
      client_plan_t plan = frame_plan(index, registered_link());
      if (chance(10)) begin
        plan.bcast = 1'b1;
        plan.link  = 8'(pick(0, 255));
      end else if (chance(3) && any_link_where(1'b0, 1'b0)) begin
        plan.link = link_where(1'b0, 1'b0);
      end
      if (chance(25)) plan.idle_cycles = pick(1, 60);
      void'(offer_frame(plan));
    end
  endtask

  task automatic test_decode();
    release_reset();
    cfg <= random_cfg();
    register_links(85, 5);
    @(edge_done);
    offer_discarded_frame();
    offer_client_mix(random_count - 1);
    offer_mpcp_mix(200, 1'b1);
    finish_test();
  endtask

  // DROPS AND ERRORS
  function automatic void offer_error_cases(int idle);
    client_plan_t plan;
    int short_lengths[4] = '{0, 1, 2, 3};  // 14, 33, 59 and 60 bytes

    void'(offer_frame(frame_plan(random_index(), 8'd5)));
    plan = frame_plan(random_index(), 8'd200);
    void'(offer_frame(plan));
    plan.bcast = 1'b1;
    void'(offer_frame(plan));
    void'(offer_frame(frame_plan(special_first + 7, 8'd7)));

    plan = frame_plan(special_first + 8, 8'd7);
    plan.outcome = EXPECT_OVERSIZE;
    void'(offer_frame(plan));
    void'(offer_frame(frame_plan(random_index(), 8'd9)));
    plan = frame_plan(special_first + 9, 8'd10);
    plan.outcome = EXPECT_OVERSIZE;
    void'(offer_frame(plan));

    plan = frame_plan(random_index(), 8'd11);
    plan.err_last = 1'b1;
    plan.outcome = EXPECT_CLIENT_ERR;
    void'(offer_frame(plan));
    plan = frame_plan(random_index(), 8'd12);
    plan.err_middle = 1'b1;
    void'(offer_frame(plan));
    plan = frame_plan(special_first, 8'd13);
    plan.err_last = 1'b1;
    plan.outcome = EXPECT_CLIENT_ERR;
    void'(offer_frame(plan));

    plan = frame_plan(random_index(), 8'd14);
    plan.underrun_beat = 3;
    plan.underrun_cycles = 4;
    plan.outcome = EXPECT_UNDERRUN;
    void'(offer_frame(plan));
    void'(offer_frame(frame_plan(random_index(), 8'd15)));

    foreach (short_lengths[i]) void'(offer_frame(frame_plan(special_first + short_lengths[i], 8'(20 + i))));
    for (int i = 4; i < 7; i++) void'(offer_frame(frame_plan(special_first + i, 8'(20 + i))));

    plan = frame_plan(random_index(), 8'd16);
    plan.link_change = 1'b1;
    void'(offer_frame(plan));
    plan = frame_plan(random_index(), 8'd129);
    plan.link_change = 1'b1;
    void'(offer_frame(plan));

    plan = frame_plan(special_first + 6, 8'd17);
    plan.underrun_beat = (plan.len + 15) / 16 - 1;
    plan.underrun_cycles = 1;
    plan.outcome = EXPECT_UNDERRUN;
    void'(offer_frame(plan));

    plan = frame_plan(random_index(), 8'd3);
    plan.bcast = 1'b1;
    plan.err_last = 1'b1;
    plan.outcome = EXPECT_CLIENT_ERR;
    void'(offer_frame(plan));
    plan = frame_plan(random_index(), 8'd130);
    plan.err_last = 1'b1;
    void'(offer_frame(plan));
    void'(offer_frame(frame_plan(random_index(), 8'd18)));

    if (idle > 0) foreach (client_queue[i]) plans[client_queue[i]].idle_cycles = idle;
  endfunction

  task automatic test_drops();
    client_plan_t plan;
    logic [LLID_N-1:0] lower_half = {{(LLID_N / 2) {1'b0}}, {(LLID_N / 2) {1'b1}}};

    release_reset();
    llid_registered <= lower_half;
    llid_active <= lower_half;
    @(edge_done);
    offer_discarded_frame();
    offer_error_cases(6);
    wait_drained(20000);
    offer_error_cases(0);
    wait_drained(20000);
    check_counts();

    // Reset in the middle of a long frame, the rest of it is discarded
    plan = frame_plan(special_first + 7, 8'd5);
    void'(offer_frame(plan));
    while (!(drive_plan >= 0 && drive_beat >= 20)) @(edge_done);
    pulse_reset(3);
    llid_registered <= lower_half;
    llid_active <= lower_half;
    offer_error_cases(0);
    finish_test();
  endtask

  // RESETS
  task automatic test_reset();
    longint release_tick;

    release_reset();
    llid_registered <= '1;
    llid_active <= '1;
    offer_discarded_frame();
    offer_client_mix(120);
    offer_mpcp_mix(8, 1'b0);

    // Mid-frame, with the frame continued from the first cycle after the sweep
    while (!(drive_plan >= 0 && drive_beat >= 8 && plans[drive_plan].len >= 600)) begin
      if (client_idle()) offer_client_mix(10);
      @(edge_done);
    end
    pulse_reset(4);
    release_tick = tick;
    void'(offer_gate(make_gate(1'b1, 8'd0, 1, int'(cfg.gate_lead) + 500, GATE_SENT)));
    gate_plans[gate_plans.size()-1].not_before = release_tick + SWEEP_CYCLES;
    void'(offer_register(release_tick + SWEEP_CYCLES));
    wait_cycles(SWEEP_CYCLES + 4);
    for (int i = 0; i < 6; i++) begin
      client_plan_t plan = frame_plan(random_index(), 8'(pick(0, 255)));
      plan.bcast = i % 2 == 0;
      void'(offer_frame(plan));
    end
    wait_drained(20000);
    llid_registered <= '1;
    llid_active <= '1;
    @(edge_done);
    offer_client_mix(60);
    offer_mpcp_mix(6, 1'b0);

    // Idle client, a new frame, a GATE and a REGISTER in the first cycle after the sweep
    wait_drained(20000);
    check_counts();
    pulse_reset(2);
    release_tick = tick;
    begin
      client_plan_t plan = frame_plan(random_index(), 8'd1);
      plan.bcast = 1'b1;
      plan.not_before = release_tick + SWEEP_CYCLES;
      void'(offer_frame(plan));
      void'(offer_frame(frame_plan(random_index(), 8'd2)));
      plan = frame_plan(random_index(), 8'd3);
      plan.bcast = 1'b1;
      void'(offer_frame(plan));
    end
    void'(offer_gate(make_gate(1'b1, 8'd0, 1, int'(cfg.gate_lead) + 500, GATE_SENT)));
    gate_plans[gate_plans.size()-1].not_before = release_tick + SWEEP_CYCLES;
    void'(offer_register(release_tick + SWEEP_CYCLES));
    wait_drained(20000);
    check_counts();

    // One-cycle reset under full traffic with a GATE waiting
    llid_registered <= '1;
    llid_active <= '1;
    @(edge_done);
    offer_client_mix(60);
    wait_cycles(700);
    void'(offer_good_gate(tick + 1));
    pulse_reset(1);
    llid_registered <= '1;
    llid_active <= '1;
    offer_client_mix(40);
    offer_mpcp_mix(6, 1'b0);
    finish_test();
  endtask

  // PARITY AGAINST GALOIS
  task automatic load_rs_tables();
    logic [BLK_W-1:0] samples[8*CW_BLKS];
    for (int i = 0; i < RS_MESSAGE_BITS; i++) rs_rows[i] = 'x;
    $readmemh({data_dir, "/ds_rs_matrix.hex"}, rs_rows);
    $readmemh({data_dir, "/ds_rs_samples.hex"}, samples);
    for (int i = 0; i < RS_MESSAGE_BITS; i++)
      if ($isunknown(rs_rows[i])) $fatal(1, "parity row %0d missing from ds_rs_matrix.hex", i);
    for (int c = 0; c < 8; c++) begin
      for (int b = 0; b < CW_BLKS; b++) cw_blocks[b] = samples[c*CW_BLKS+b];
      if ($isunknown(cw_blocks[0]) || !rs_parity_matches())
        $fatal(1, "parity check does not reproduce galois sample codeword %0d", c);
    end
    rs_check = 1'b1;
  endtask

  task automatic test_rs_galois();
    load_rs_tables();
    release_reset();
    register_links(90, 0);
    @(edge_done);
    offer_discarded_frame();
    offer_client_mix(random_count - 1);
    offer_mpcp_mix(120, 1'b0);
    wait_drained(20000);
    $display("RESULT: %s: %0d codewords checked against galois", test_name, rs_checked);
    if (rs_checked < 100) fail($sformatf("only %0d codewords checked", rs_checked));
    finish_test();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "+test=NAME is missing");
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "+data_dir=DIR is missing");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("max_cycles=%d", max_ticks)) max_ticks = 400000;
    rng_state = longint'(seed) * 64'h0000_0100_0000_01B3;
    ds_model_init(seed);
    if (ds_model_crc8(0) != 'hE0 || ds_model_crc8(LLID_BCAST) != 'hD1)
      $fatal(1, "the model's preamble CRC-8 does not give the specification's examples");
    load_frames();
    $display("tb_ds: %s, seed %0d, %0d frames", test_name, seed, frame_len.size());

    wait_cycles(3);
    case (test_name)
      "ds_throughput": test_throughput();
      "ds_cw_boundary": test_cw_boundary();
      "ds_idle_cross": test_idle_cross();
      "ds_decode": test_decode();
      "ds_drops": test_drops();
      "ds_reset": test_reset();
      "ds_rs_galois": test_rs_galois();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  end
