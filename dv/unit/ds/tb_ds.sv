module tb_ds;
  timeunit 1ns; timeprecision 1ps;

  import bat_pkg::*;
  import tb_ds_pkg::*;

  // CLOCK, RESET AND DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.4 clk = ~clk;

  time_t                        now;
  logic                         sweep_busy;
  llid_t                        sweep_addr;
  cfg_t                         cfg = default_cfg();

  logic       [     AXIS_W-1:0] tdata = '0;
  logic       [AXIS_KEEP_W-1:0] tkeep = '0;
  logic                         tlast = 1'b0;
  logic       [AXIS_USER_W-1:0] tuser = '0;
  logic                         tvalid = 1'b0;
  logic                         tready;

  logic       [     LLID_N-1:0] llid_registered = '0;
  logic       [     LLID_N-1:0] llid_active = '0;

  logic                         reg_valid = 1'b0;
  reg_desc_t                    reg_desc = '0;
  logic                         reg_ready;
  logic                         reg_sent_valid;
  reg_desc_t                    reg_sent;
  logic                         gate_valid = 1'b0;
  gate_desc_t                   gate_desc = '0;
  logic                         gate_ready;
  logic                         gate_done_valid;
  gate_done_t                   gate_done;

  xgmii_blk_t [      SLOTS-1:0] xgmii;
  ds_side_t   [      SLOTS-1:0] side;
  evt_vec_t                     evt_mac;
  evt_vec_t                     evt_pcs;
  logic       [      PMA_W-1:0] pma_data;
  logic                         laser_en;
  logic                         fatal;

  bat_time u_time (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_now       (now),
      .o_sweep_busy(sweep_busy),
      .o_sweep_addr(sweep_addr)
  );

  bat_ds_mac u_ds_mac (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_now            (now),
      .i_sweep_busy     (sweep_busy),
      .i_tdata          (tdata),
      .i_tkeep          (tkeep),
      .i_tlast          (tlast),
      .i_tuser          (tuser),
      .i_tvalid         (tvalid),
      .o_tready         (tready),
      .i_llid_registered(llid_registered),
      .i_llid_active    (llid_active),
      .i_reg_valid      (reg_valid),
      .i_reg            (reg_desc),
      .o_reg_ready      (reg_ready),
      .o_reg_sent_valid (reg_sent_valid),
      .o_reg_sent       (reg_sent),
      .i_gate_valid     (gate_valid),
      .i_gate           (gate_desc),
      .o_gate_ready     (gate_ready),
      .o_gate_done_valid(gate_done_valid),
      .o_gate_done      (gate_done),
      .o_xgmii          (xgmii),
      .o_side           (side),
      .o_evt            (evt_mac)
  );

  bat_ds_pcs u_ds_pcs (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sweep_busy  (sweep_busy),
      .i_xgmii       (xgmii),
      .i_side        (side),
      .o_pma_data    (pma_data),
      .o_pma_laser_en(laser_en),
      .o_fatal       (fatal),
      .o_evt         (evt_pcs)
  );

  // TEST STATE
  typedef struct {
    int         plan;
    gate_desc_t desc;        // as offered, start times filled in
    longint     take_cycle;
    int         done;        // 0 not yet, 1 sent, 2 cancelled
    bit         seen;        // decoded from the line
    bit         active;      // its LLID in i_llid_active when taken
  } gate_rec_t;

  typedef struct {
    int     plan;
    longint take_cycle;
    longint sent_cycle;  // -1 until the sent pulse
    bit     seen;
  } reg_rec_t;

  typedef struct {
    longint cycle;
    int     slot;
    int     lane;
    int     phase;
  } mac_start_t;

  typedef enum int {
    LINE_NONE,
    LINE_CLIENT,
    LINE_GATE,
    LINE_REG
  } line_kind_e;

  event edge_done;
  string test_name;
  string data_dir;
  int seed;
  longint tick = 0;  // edges since time zero
  longint cycle = -1;  // edges since the release of i_rst_n
  longint max_ticks;
  int errors = 0;
  bit trace = 1'b0;
  logic laser_before = 1'b0;
  longint unsigned rng_state;

  // CLIENT FRAMES
  client_plan_t plans[$];
  int client_queue[$];
  int client_expect[$];
  int frame_len[$];
  int frame_crc[$];
  int special_first;
  int random_first;
  int random_count;
  int longest_first;
  int longest_count;
  int random_next = 0;
  int longest_next = 0;

  // CLIENT DRIVER
  int drive_plan = -1;
  int drive_beat;
  int underrun_left;
  int idle_left = 0;
  bit discard_next = 1'b0;
  int adapt_plan = -1;
  int adapt_start_index;
  int adapt_lane_cover[3][2];
  int mac_start_count = 0;
  int offer_deficit_cover[5];
  int track_offer_deficit = 0;  // 1 GATEs, 2 longest frames
  int offer_at_deficit = -1;  // hold tracked offers until the mirror shows this deficit

  // DESCRIPTORS
  gate_plan_t gate_plans[$];
  int gate_queue[$];
  reg_plan_t reg_plans[$];
  int reg_queue[$];
  int gate_offered = -1;
  int reg_offered = -1;
  gate_desc_t gate_offered_desc;
  gate_rec_t gates[$];
  reg_rec_t regs[$];
  int gate_done_ptr = 0;
  int gate_line_ptr = 0;
  int reg_sent_ptr = 0;
  int reg_line_ptr = 0;

  // MAC OUTPUT
  mac_start_t mac_starts[$];
  bit mac_in_frame = 1'b0;
  bit mac_after_end = 1'b0;
  bit mac_last_error = 1'b0;
  int gap_bytes;
  int gap_deleted;
  longint gap_sum = 0;
  longint gap_count = 0;
  bit check_gap_range = 1'b0;
  longint mac_slot0_start = -1;

  // FEC BUFFER AND CODEWORDS
  longint deleted_total = 0;
  longint deleted_hist[16];
  longint parity_total = 0;
  longint displaced = 0;
  longint displaced_max = 0;
  logic [BLK_W-1:0] cw_blocks[CW_BLKS];
  bit rs_check = 1'b0;
  logic [255:0] rs_rows[RS_MESSAGE_BITS];
  longint rs_checked = 0;

  // LINE FRAMES
  line_kind_e last_line_kind = LINE_NONE;
  int last_line_index = -1;
  longint line_frames = 0;
  longint lost_at_reset = 0;

  // THROUGHPUT
  bit measure = 1'b0;
  longint measure_first_bit = -1;
  longint measure_last_bit;
  longint measure_bytes = 0;
  longint measure_frames = 0;
  int measure_prev_bytes;

  // PER-LINK FRAME EVENTS
  // Read-only probe of the sent lane of the MAC's o_link_evt, which this pair
  // leaves unconnected.
  typedef struct {
    longint    cycle;
    link_evt_t evt;
  } sent_evt_t;

  sent_evt_t sent_events[$];
  longint count_checked = 0;
  longint count_parity = 0;  // of those, frames with parity inside

  // EVENTS
  int evt_seen[EV_N];
  int evt_expect[EV_N];
  bit fatal_seen = 1'b0;

  localparam evt_vec_t MAC_EVENTS = evt_vec_t'((1 << (EV_DS_REG_SENT + 1)) - 1);
  localparam evt_vec_t PCS_EVENTS = evt_vec_t'(1) << EV_FEC_BUF_FATAL;

  // REPORTING
  function automatic void fail(string text);
    errors++;
    $error("[tick %0d cycle %0d] %s", tick, cycle, text);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  // RANDOM NUMBERS
  function automatic longint unsigned next_random();
    longint unsigned z;
    rng_state += 64'h9E37_79B9_7F4A_7C15;
    z = rng_state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int pick(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(next_random() % longint'(hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return pick(0, 99) < percent;
  endfunction

  // RESET ENTRY
  // The units this testbench plays are reset with the pair: descriptors are
  // withdrawn and no LLID is registered. The client is not reset.
  task automatic enter_reset();
    lost_at_reset += client_expect.size();
    for (int i = gate_line_ptr; i < gates.size(); i++) if (gates[i].done != 2) lost_at_reset++;
    lost_at_reset += regs.size() - reg_line_ptr;
    client_expect.delete();
    mac_starts.delete();
    sent_events.delete();
    gates.delete();
    regs.delete();
    gate_done_ptr = 0;
    gate_line_ptr = 0;
    reg_sent_ptr  = 0;
    reg_line_ptr  = 0;
    gate_offered  = -1;
    reg_offered   = -1;
    gate_queue.delete();
    reg_queue.delete();
    adapt_plan = -1;
    mac_start_count = 0;

    ds_model_line_reset();
    ds_model_mirror_reset();
    mac_in_frame = 1'b0;
    mac_after_end = 1'b0;
    mac_slot0_start = -1;
    deleted_total = 0;
    parity_total = 0;
    foreach (deleted_hist[i]) deleted_hist[i] = 0;
    last_line_kind = LINE_NONE;
    discard_next = 1'b1;
    foreach (evt_seen[i]) begin
      evt_seen[i]   = 0;
      evt_expect[i] = 0;
    end

    cfg <= default_cfg();
    llid_registered <= '0;
    llid_active <= '0;
  endtask

  // TIME AND RESET CHECKS
  function automatic void check_in_reset();
    if (tready) fail("o_tready high in reset");
    if (gate_valid && gate_ready) fail("GATE taken in reset");
    if (reg_valid && reg_ready) fail("REGISTER taken in reset");
    if (laser_en) fail("laser enabled in reset");
  endfunction

  function automatic void check_time();
    time_t want = local_time(cycle);
    if (now !== want)
      fail($sformatf("localTime %0d.%0d, expected %0d.%0d", now.tq, now.fifth, want.tq, want.fifth
           ));
    if (sweep_busy !== (cycle < SWEEP_CYCLES)) fail($sformatf("sweep busy is %b", sweep_busy));
    if (cycle < SWEEP_CYCLES && sweep_addr !== llid_t'(cycle))
      fail($sformatf("sweep address %0d", sweep_addr));
    if (cycle < SWEEP_CYCLES && tready !== 1'b0) fail("o_tready high during the sweep");
    if (cycle < SWEEP_CYCLES && laser_en !== 1'b0) fail("laser enabled during the sweep");
    if (cycle >= SWEEP_CYCLES + L_DS_CYCLES && laser_en !== 1'b1) fail("laser off after the sweep");
    if (trace && cycle > 0 && laser_en !== laser_before)
      $display("trace %0d: laser enable %b", cycle, laser_en);
    laser_before = laser_en;
  endfunction

  function automatic void monitor_events();
    if ((evt_mac & ~MAC_EVENTS) != '0)
      fail($sformatf("MAC drives events it does not own: %h", evt_mac));
    if ((evt_pcs & ~PCS_EVENTS) != '0)
      fail($sformatf("PCS drives events it does not own: %h", evt_pcs));
    for (int e = 0; e < EV_N; e++) if (evt_mac[e] || evt_pcs[e]) evt_seen[e]++;
    if (fatal && !fatal_seen) begin
      fatal_seen = 1'b1;
      fail("FEC buffer fatal status raised");
    end
  endfunction

  function automatic void monitor_link_events();
    link_evt_t sent = u_ds_mac.o_link_evt[DS_LANE_SENT];
    if (!sent.valid) return;
    if (sent.cnt != MIB_DS_FRAMES || sent.inc != 3'd1 || sent.marked)
      fail($sformatf("sent frame event counter %0d inc %0d marked %b", sent.cnt, sent.inc, sent.marked));
    sent_events.push_back('{cycle, sent});
  endfunction

  // Parity groups that start after line block first and before line block last
  function automatic longint parity_groups_between(longint first, longint last);
    longint before_last = last - 1 < FIRST_CW_BLOCK + CW_DATA ? 0 :
        (last - 1 - FIRST_CW_BLOCK - CW_DATA) / CW_BLKS + 1;
    longint up_to_first = first < FIRST_CW_BLOCK + CW_DATA ? 0 :
        (first - FIRST_CW_BLOCK - CW_DATA) / CW_BLKS + 1;
    return before_last - up_to_first;
  endfunction

  // A client frame is counted Lds cycles, plus 2 for every parity group
  // between its /S/ block and its terminating block, before that block is on
  // the line. bytes is the expected count, or -1 for an errored frame.
  function automatic void check_count_cycle(int p, longint s_bit, longint end_block, int bytes);
    sent_evt_t got;
    longint groups;
    longint want_cycle;
    if (plans[p].bcast) return;
    if (sent_events.size() == 0) begin
      fail($sformatf("frame %0d on the line without a per-link frame event", p));
      return;
    end
    got = sent_events.pop_front();
    groups = parity_groups_between(s_bit / BLK_W, end_block);
    want_cycle = end_block / SLOTS - L_DS_CYCLES - 2 * groups;
    if (got.cycle != want_cycle)
      fail($sformatf("frame %0d counted at cycle %0d, %0d cycles before its terminating block, expected %0d (%0d parity groups)",
                     p, got.cycle, end_block / SLOTS - got.cycle, L_DS_CYCLES + 2 * groups, groups));
    if (int'(got.evt.link) != int'(plans[p].link))
      fail($sformatf("frame %0d counted for link %0d, expected %0d", p, got.evt.link, plans[p].link));
    if (bytes >= 0 && int'(got.evt.bytes) != bytes)
      fail($sformatf("frame %0d counted with %0d bytes, expected %0d", p, got.evt.bytes, bytes));
    if (bytes < 0 && got.evt.bytes % 16 != 0)
      fail($sformatf("errored frame %0d counted with %0d bytes, not whole beats", p, got.evt.bytes));
    count_checked++;
    if (groups > 0) count_parity++;
  endfunction

  // MAC OUTPUT
  function automatic void on_mac_start(int slot, int lane, int phase, int deficit);
    if (deficit != 0) fail($sformatf("/S/ sent with a deletion deficit of %0d", deficit));
    if (mac_after_end && !mac_last_error) begin
      int gap = gap_bytes - 8 * gap_deleted;
      if (gap < MIN_GAP_BYTES) fail($sformatf("gap of %0d bytes", gap));
      if (check_gap_range) begin
        if (gap > MAX_GAP_BYTES)
          fail($sformatf("gap of %0d bytes between back-to-back frames", gap));
        gap_sum += gap;
        gap_count++;
      end
    end
    if (adapt_plan >= 0 && mac_start_count == adapt_start_index) place_adaptive(phase, lane);
    if (trace) $display("trace %0d: /S/ slot %0d lane %0d phase %0d", cycle, slot, lane, phase);
    mac_starts.push_back('{cycle, slot, lane, phase});
    mac_start_count++;
    if (slot == 0 && lane == 0) mac_slot0_start = cycle;
    mac_in_frame  = 1'b1;
    mac_after_end = 1'b0;
  endfunction

  function automatic void end_mac_frame(bit error);
    mac_in_frame   = 1'b0;
    mac_after_end  = 1'b1;
    mac_last_error = error;
    gap_bytes      = 0;
    gap_deleted    = 0;
  endfunction

  function automatic void monitor_mac();
    for (int slot = 0; slot < SLOTS; slot++) begin
      xgmii_blk_t blk = xgmii[slot];
      bit idle = xgmii_all_idle(blk);
      int phase = ds_model_mirror_phase();
      int deficit = ds_model_mirror_deficit();
      bit deleted = 1'b0;
      bit has_start = xgmii_is(blk, 0, XC_START) || xgmii_is(blk, 4, XC_START);

      if (cycle >= SWEEP_CYCLES) begin
        deleted = ds_model_mirror_block(int'(idle)) != 0;
        if (deleted) begin
          deleted_total++;
          if (mac_after_end) gap_deleted++;
        end
      end
      if (side[slot].sop !== has_start)
        fail($sformatf(
             "slot %0d sideband sop %b on a block %s /S/",
             slot,
             side[slot].sop,
             has_start ? "with" : "without"
             ));
      if (has_start && side[slot].phase !== 5'(phase))
        fail($sformatf("sideband phase %0d, the mirror has %0d", side[slot].phase, phase));

      for (int lane = 0; lane < 8; lane++) begin
        if (!blk.ctrl[lane]) begin
          if (!mac_in_frame)
            fail($sformatf("data byte outside a frame in slot %0d lane %0d", slot, lane));
        end else if (xgmii_is(blk, lane, XC_START)) begin
          if (mac_in_frame) fail("/S/ inside a frame");
          if (lane != 0 && lane != 4) fail($sformatf("/S/ in lane %0d", lane));
          on_mac_start(slot, lane, phase, deficit);
        end else if (xgmii_is(blk, lane, XC_TERM)) begin
          if (!mac_in_frame) fail("/T/ outside a frame");
          end_mac_frame(1'b0);
          gap_bytes = 1;
        end else if (xgmii_is(blk, lane, XC_ERROR)) begin
          if (mac_in_frame) end_mac_frame(1'b1);
        end else if (xgmii_is(blk, lane, XC_IDLE)) begin
          if (mac_in_frame) fail("idle inside a frame");
          else if (mac_after_end) gap_bytes++;
        end else begin
          fail($sformatf("control character %02h", xgmii_byte(blk, lane)));
        end
      end
    end
  endfunction

  // Choose the frame length so that its last FCS byte lands end_offset bytes
  // past the end of a codeword, counting from the /S/ block's data position.
  function automatic void place_adaptive(int phase, int lane);
    int p = adapt_plan;
    int len = 0;
    int last_byte;
    for (int m = 1; m < 12; m++) begin
      len = 8 * (CW_DATA * m - phase) - 12 - lane + plans[p].end_offset;
      if (len >= 400) break;
    end
    if (drive_plan == p && drive_beat >= (len + 15) / 16)
      fail("adaptive frame placed after its last beat was sent");
    plans[p].id = ds_model_frame_prefix(plans[p].base_id, len);
    plans[p].len = len;
    last_byte = lane + 8 + len + 4 - 1;
    plans[p].end_pos = (phase + last_byte / 8) % CW_DATA;
    plans[p].end_byte = last_byte % 8;
    adapt_lane_cover[plans[p].end_offset+1][lane/4]++;
    adapt_plan = -1;
  endfunction

  // DESCRIPTORS
  function automatic void monitor_descriptors();
    if (gate_valid && gate_ready) begin
      if (trace) $display("trace %0d: GATE %0d taken", cycle, gate_offered);
      gates.push_back('{gate_offered, gate_desc, cycle, 0, 1'b0, llid_active[gate_desc.llid]});
      gate_offered = -1;
    end
    if (reg_valid && reg_ready) begin
      if (trace) $display("trace %0d: REGISTER %0d taken", cycle, reg_offered);
      regs.push_back('{reg_offered, cycle, -1, 1'b0});
      reg_offered = -1;
    end

    if (reg_sent_valid) begin
      if (reg_sent_ptr >= regs.size()) begin
        fail("REGISTER sent pulse with no REGISTER taken");
      end else begin
        reg_rec_t rec = regs[reg_sent_ptr];
        if (reg_sent !== reg_plans[rec.plan].desc)
          fail($sformatf("REGISTER sent echoes %h, expected %h", reg_sent, reg_plans[rec.plan].desc
               ));
        if (mac_slot0_start != cycle)
          fail("REGISTER sent pulse without an /S/ in slot 0 of that cycle");
        regs[reg_sent_ptr].sent_cycle = cycle;
        reg_sent_ptr++;
      end
    end

    if (gate_done_valid) begin
      if (gate_done_ptr >= gates.size()) begin
        fail("GATE done pulse with no GATE taken");
      end else begin
        gate_rec_t  rec = gates[gate_done_ptr];
        gate_plan_t plan = gate_plans[rec.plan];
        if (gate_done.win_idx !== rec.desc.win_idx || gate_done.count !== rec.desc.count)
          fail($sformatf(
               "GATE done echoes index %0d count %0d, expected %0d and %0d",
               gate_done.win_idx,
               gate_done.count,
               rec.desc.win_idx,
               rec.desc.count
               ));
        if (plan.outcome == GATE_SENT && gate_done.cancelled)
          fail($sformatf("GATE %0d cancelled, it should have been sent", rec.plan));
        if (plan.outcome == GATE_CANCEL && !gate_done.cancelled)
          fail($sformatf("GATE %0d not cancelled", rec.plan));
        gates[gate_done_ptr].done = gate_done.cancelled ? 2 : 1;
        if (gate_done.cancelled && rec.seen) fail("GATE reported cancelled after it was sent");
        gate_done_ptr++;
      end
    end
  endfunction

  // CLIENT INPUT
  function automatic void on_first_beat(int p);
    bit drop = !plans[p].bcast && !llid_registered[plans[p].link];
    if (drop) begin
      evt_expect[EV_DS_UNREG_DROP]++;
      plans[p].outcome = EXPECT_DROP;
      return;
    end
    client_expect.push_back(p);
    evt_expect[EV_DS_FRAME]++;
    case (plans[p].outcome)
      EXPECT_OVERSIZE: evt_expect[EV_DS_OVERSIZE]++;
      EXPECT_CLIENT_ERR: evt_expect[EV_DS_CLIENT_ERR]++;
      EXPECT_UNDERRUN: evt_expect[EV_DS_UNDERRUN]++;
      default: ;
    endcase
    if (plans[p].adaptive) begin
      adapt_plan = p;
      adapt_start_index = plans[p].start_index;
    end
  endfunction

  function automatic void monitor_client();
    if (!(tvalid && tready)) return;
    if (drive_plan < 0) begin
      fail("beat taken while the client offers none");
      return;
    end
    if (discard_next) begin
      discard_next = 1'b0;
      plans[drive_plan].outcome = EXPECT_DISCARD;
      evt_expect[EV_DS_RESET_DISCARD]++;
    end else if (drive_beat == 0) begin
      if (trace)
        $display(
            "trace %0d: frame %0d first beat, %0d bytes", cycle, drive_plan, plans[drive_plan].len
        );
      on_first_beat(drive_plan);
    end
    drive_beat++;
    if (tlast) begin
      if (trace) $display("trace %0d: frame %0d last beat", cycle, drive_plan);
      drive_plan = -1;
      end
  endfunction

  task automatic drive_client();
    bit [AXIS_W-1:0] data;
    bit [AXIS_KEEP_W-1:0] keep;
    bit last;
    client_plan_t p;
    logic [7:0] link;

    if (drive_plan < 0 && idle_left > 0) begin
      idle_left--;
    end else if (drive_plan < 0 && client_queue.size() > 0 && plans[client_queue[0]].idle_cycles > 0) begin
      idle_left = plans[client_queue[0]].idle_cycles - 1;
      plans[client_queue[0]].idle_cycles = 0;
    end else if (drive_plan < 0 && client_queue.size() > 0 && tick + 1 >= plans[client_queue[0]].not_before &&
                 !(track_offer_deficit == 2 && plans[client_queue[0]].len == CLIENT_MAX_BYTES &&
                   offer_at_deficit >= 0 && ds_model_mirror_deficit() != offer_at_deficit)) begin
      drive_plan = client_queue.pop_front();
      drive_beat = 0;
      underrun_left = plans[drive_plan].underrun_cycles;
      if (track_offer_deficit == 2 && plans[drive_plan].len == CLIENT_MAX_BYTES)
        offer_deficit_cover[ds_model_mirror_deficit()]++;
    end
    if (drive_plan < 0) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
      return;
    end

    p = plans[drive_plan];
    if (drive_beat > 0 && drive_beat == p.underrun_beat && underrun_left > 0) begin
      underrun_left--;
      tvalid <= 1'b0;
      return;
    end
    if (p.adaptive && p.len < 0) begin
      ds_model_frame_beat(p.base_id, drive_beat, data, keep, last);
      if (drive_beat >= (CLIENT_MAX_BYTES / 16) - 1) fail("adaptive frame never placed");
      last = 1'b0;
    end else begin
      ds_model_frame_beat(p.id, drive_beat, data, keep, last);
    end
    link = (p.link_change && drive_beat > 0) ? ~p.link : p.link;
    tdata <= data;
    tkeep <= keep;
    tlast <= last;
    tuser[7:0] <= link;
    tuser[TUSER_BCAST] <= p.bcast;
    tuser[TUSER_ERR] <= (last && p.err_last) || (!last && drive_beat == 1 && p.err_middle);
    tvalid <= 1'b1;
  endtask

  task automatic drive_descriptors();
    if (!rst_n) begin
      gate_valid <= 1'b0;
      reg_valid  <= 1'b0;
      return;
    end
    if (gate_offered < 0 && gate_queue.size() > 0 && tick + 1 >= gate_plans[gate_queue[0]].not_before &&
        !(track_offer_deficit == 1 && offer_at_deficit >= 0 && ds_model_mirror_deficit() != offer_at_deficit)) begin
      tq_t offer_tq = local_time(cycle + 1).tq;
      gate_offered = gate_queue.pop_front();
      if (trace) $display("trace %0d: GATE %0d offered", cycle, gate_offered);
      gate_offered_desc = gate_plans[gate_offered].desc;
      for (int g = 0; g < GATE_GRANTS_MAX; g++)
      if (g < int'(gate_offered_desc.count))
        gate_offered_desc.grants[g].start = offer_tq + tq_t'(gate_plans[gate_offered].offset[g]);
      if (track_offer_deficit == 1) offer_deficit_cover[ds_model_mirror_deficit()]++;
    end
    if (reg_offered < 0 && reg_queue.size() > 0 && tick + 1 >= reg_plans[reg_queue[0]].not_before)
    begin
      reg_offered = reg_queue.pop_front();
      if (trace) $display("trace %0d: REGISTER %0d offered", cycle, reg_offered);
    end
    gate_valid <= gate_offered >= 0;
    if (gate_offered >= 0) gate_desc <= gate_offered_desc;
    reg_valid <= reg_offered >= 0;
    if (reg_offered >= 0) reg_desc <= reg_plans[reg_offered].desc;
  endtask

  // PMA OUTPUT
  function automatic logic [255:0] rs_parity();
    logic [255:0] parity = '0;
    for (int d = 0; d < CW_DATA; d++) begin
      if (cw_blocks[d][0]) parity ^= rs_rows[FEC_BLK_W*d];
      for (int bit_index = 2; bit_index < BLK_W; bit_index++)
      if (cw_blocks[d][bit_index]) parity ^= rs_rows[FEC_BLK_W*d+bit_index-1];
    end
    return parity;
  endfunction

  function automatic bit rs_parity_matches();
    logic [255:0] parity = rs_parity();
    for (int q = 0; q < CW_PAR; q++)
    if (cw_blocks[CW_DATA+q][BLK_W-1:2] !== parity[64*q+:64]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [1:0] parity_header(int q);
    return (q == 0 || q == 3) ? SH_PAR0 : SH_PAR1;
  endfunction

  function automatic void monitor_pma();
    longint s_bit;
    longint end_block;
    int llid;
    int len;
    int flags;
    int place;

    ds_model_line_push(cycle, pma_data);
    for (int slot = 0; slot < SLOTS; slot++) begin
      longint block = SLOTS * cycle + slot;
      logic [BLK_W-1:0] blk = pma_data[BLK_W*slot+:BLK_W];
      if (block >= SLOTS * L_DS_CYCLES && block < FIRST_CW_BLOCK) begin
        if (blk[1:0] !== SH_CTRL)
          fail($sformatf("line block %0d before the first codeword has header %b", block, blk[1:0]
               ));
      end else if (block >= FIRST_CW_BLOCK) begin
        int pos = int'((block - FIRST_CW_BLOCK) % CW_BLKS);
        cw_blocks[pos] = blk;
        if (pos < CW_DATA) begin
          if (blk[1:0] !== SH_CTRL && blk[1:0] !== SH_DATA)
            fail($sformatf("line block %0d at data position %0d has header %b", block, pos, blk[1:0]
                 ));
        end else begin
          parity_total++;
          if (blk[1:0] !== parity_header(pos - CW_DATA))
            fail($sformatf(
                 "line block %0d at parity position %0d has header %b",
                 block,
                 pos - CW_DATA,
                 blk[1:0]
                 ));
        end
        if (pos == CW_BLKS - 1 && rs_check) begin
          if (!rs_parity_matches())
            fail($sformatf("codeword ending at line block %0d: parity differs from galois", block));
          rs_checked++;
        end
      end
    end

    deleted_hist[cycle%16] = deleted_total;
    if (cycle >= L_DS_CYCLES) begin
      displaced = parity_total - deleted_hist[(cycle-L_DS_CYCLES)%16];
      if (displaced > displaced_max) displaced_max = displaced;
    end

    while (ds_model_line_pop(
        s_bit, end_block, llid, len, flags, place
    ) != 0)
    check_line_frame(s_bit, end_block, llid, len, flags, place);
  endfunction

  // LINE FRAMES
  function automatic void check_line_frame(longint s_bit, longint end_block, int llid, int len,
                                           int flags, int place);
    int s_pos = place & 255;
    int lane = (place >> 24) & 255;
    int slot = (flags >> LF_SLOT) & 1;
    longint s_cycle = s_bit / PMA_W;

    line_frames++;
    if (mac_starts.size() == 0) begin
      fail("frame on the line with no /S/ at the MAC output");
    end else begin
      mac_start_t start = mac_starts.pop_front();
      longint want_bit = (start.cycle + L_DS_CYCLES) * PMA_W + start.slot * BLK_W;
      if (s_bit != want_bit)
        fail($sformatf(
             "/S/ of MAC cycle %0d slot %0d reached the line %0d bits after the expected bit %0d",
             start.cycle,
             start.slot,
             s_bit - want_bit,
             want_bit
             ));
      if (lane != start.lane)
        fail($sformatf("/S/ in lane %0d on the line, %0d at the MAC", lane, start.lane));
      if (s_pos != start.phase)
        fail($sformatf("/S/ at codeword position %0d, MAC Control predicted %0d", s_pos, start.phase
             ));
    end
    // An errored frame may be cut inside its preamble
    if (flags[LF_ERROR] && len == 0 && !flags[LF_MPCP]) begin
      check_cut_frame(s_bit, end_block);
      return;
    end
    if (!flags[LF_PREAMBLE] || !flags[LF_CRC8])
      fail($sformatf("preamble or CRC-8 wrong (flags %b)", flags[5:0]));

    if (flags[LF_MPCP]) check_mpcp(s_cycle, llid, len, flags, slot, lane);
    else check_client(s_bit, end_block, llid, len, flags, place);
  endfunction

  function automatic void check_cut_frame(longint s_bit, longint end_block);
    int p;
    last_line_kind = LINE_CLIENT;
    if (client_expect.size() == 0) begin
      fail("errored frame on the line, none expected");
      return;
    end
    p = client_expect.pop_front();
    last_line_index = p;
    if (plans[p].outcome == EXPECT_PASS)
      fail($sformatf("frame %0d was cut with an error in its preamble", p));
    check_count_cycle(p, s_bit, end_block, 0);
  endfunction

  function automatic void check_client(longint s_bit, longint end_block, int llid, int len,
                                       int flags, int place);
    int p;
    client_plan_t plan;
    int want_llid;
    last_line_kind = LINE_CLIENT;
    if (client_expect.size() == 0) begin
      fail($sformatf("client frame of %0d bytes on the line, none expected", len));
      return;
    end
    p = client_expect.pop_front();
    plan = plans[p];
    last_line_index = p;
    want_llid = plan.bcast ? int'(LLID_BCAST) : int'(plan.link);
    if (llid != want_llid)
      fail($sformatf("frame %0d carries LLID %h, expected %h", p, llid, want_llid));

    if (plan.outcome == EXPECT_PASS) begin
      int bytes = (plan.len < CLIENT_MIN_BYTES ? CLIENT_MIN_BYTES : plan.len) + 4;
      if (flags[LF_ERROR]) fail($sformatf("frame %0d ended with an error", p));
      else if (!flags[LF_FCS]) fail($sformatf("frame %0d has a wrong FCS", p));
      if (ds_model_line_match(plan.id) == 0)
        fail($sformatf(
             "frame %0d (%0d bytes) differs on the line (%0d bytes seen)", p, plan.len, len));
      if (plan.crc_known && ds_model_line_crc32() != plan.crc)
        fail($sformatf("frame %0d CRC-32 %h, zlib gives %h", p, ds_model_line_crc32(), plan.crc));
      if (plan.adaptive) begin
        int end_pos = (place >> 8) & 255;
        int end_byte = (place >> 16) & 255;
        if (end_pos != plan.end_pos || end_byte != plan.end_byte)
          fail($sformatf(
               "frame %0d ends at position %0d byte %0d, expected %0d byte %0d",
               p,
               end_pos,
               end_byte,
               plan.end_pos,
               plan.end_byte
               ));
      end
      if (measure) begin
        if (measure_first_bit < 0) begin
          measure_first_bit = s_bit;
        end else begin
          measure_bytes += measure_prev_bytes;
          measure_frames++;
          measure_last_bit = s_bit;
        end
        measure_prev_bytes = bytes;
      end
      check_count_cycle(p, s_bit, end_block, bytes);
    end else begin
      if (!flags[LF_ERROR])
        fail($sformatf("frame %0d (%s) was not ended with an error", p, plan.outcome.name()));
      if (ds_model_line_prefix(plan.id) == 0)
        fail($sformatf("frame %0d differs before its error", p));
      if (plan.outcome == EXPECT_OVERSIZE && (len + 4 < FRAME_MAX - 48 || len + 4 > FRAME_MAX + 8))
        fail($sformatf("oversize frame %0d cut after %0d bytes", p, len + 4));
      check_count_cycle(p, s_bit, end_block, -1);
    end
  endfunction

  function automatic void check_mpcp(longint s_cycle, int llid, int len, int flags, int slot,
                                     int lane);
    frame_bytes_t seen;
    frame_bytes_t want;
    bit [8*MPCP_BYTES-1:0] head;
    logic [15:0] opcode;
    tq_t ts = timestamp_of(s_cycle - L_DS_CYCLES);
    string diff;

    ds_model_line_head(head);
    seen   = head;
    opcode = {seen[8*14+:8], seen[8*15+:8]};
    if (slot != 0 || lane != 0)
      fail($sformatf("MPCP frame starts in slot %0d lane %0d", slot, lane));
    if (len != MPCP_BYTES) fail($sformatf("MPCP frame of %0d bytes", len));
    if (flags[LF_ERROR] || !flags[LF_FCS])
      fail($sformatf("MPCP frame with error or FCS fault (flags %b)", flags[5:0]));

    if (opcode == OPC_GATE) begin
      gate_rec_t rec;
      while (gate_line_ptr < gates.size() && gates[gate_line_ptr].done == 2) gate_line_ptr++;
      if (gate_line_ptr >= gates.size()) begin
        fail("GATE on the line with none taken");
        return;
      end
      rec = gates[gate_line_ptr];
      if (rec.done == 0) fail($sformatf("GATE %0d on the line before its done pulse", rec.plan));
      want = gate_frame(rec.desc, cfg, ts);
      diff = frame_diff(want, seen);
      if (diff != "")
        fail($sformatf("GATE %0d sent at cycle %0d: %s", rec.plan, s_cycle - L_DS_CYCLES, diff));
      if (llid != (rec.desc.disc ? int'(LLID_BCAST) : int'(rec.desc.llid)))
        fail($sformatf("GATE %0d carries LLID %h", rec.plan, llid));
      if (tq_after(rec.desc.grants[0].start, ts + tq_t'(cfg.gate_lead)) < 0)
        fail($sformatf(
             "GATE %0d sent with timestamp %0d, later than its start %0d less the lead",
             rec.plan,
             ts,
             rec.desc.grants[0].start
             ));
      if (!rec.desc.disc && !rec.active)
        fail($sformatf("GATE %0d sent to an inactive LLID", rec.plan));
      if (gate_plans[rec.plan].after_reg >= 0 &&
          !(last_line_kind == LINE_REG && last_line_index == gate_plans[rec.plan].after_reg))
        fail($sformatf(
             "GATE %0d offered with REGISTER %0d did not follow it directly (%s %0d came before it)",
             rec.plan,
             gate_plans[rec.plan].after_reg,
             last_line_kind.name(),
             last_line_index
             ));
      gates[gate_line_ptr].seen = 1'b1;
      gate_line_ptr++;
      last_line_kind  = LINE_GATE;
      last_line_index = rec.plan;
    end else if (opcode == OPC_REGISTER) begin
      reg_rec_t rec;
      if (reg_line_ptr >= regs.size()) begin
        fail("REGISTER on the line with none taken");
        return;
      end
      rec = regs[reg_line_ptr];
      if (rec.sent_cycle < 0)
        fail($sformatf("REGISTER %0d on the line without a sent pulse", rec.plan));
      else if (rec.sent_cycle + L_DS_CYCLES != s_cycle)
        fail($sformatf(
             "REGISTER %0d sent pulse at cycle %0d, its /S/ reached the line at %0d",
             rec.plan,
             rec.sent_cycle,
             s_cycle
             ));
      want = register_frame(reg_plans[rec.plan].desc, cfg, ts);
      diff = frame_diff(want, seen);
      if (diff != "") fail($sformatf("REGISTER %0d: %s", rec.plan, diff));
      if (llid != int'(LLID_BCAST)) fail($sformatf("REGISTER %0d carries LLID %h", rec.plan, llid));
      regs[reg_line_ptr].seen = 1'b1;
      reg_line_ptr++;
      last_line_kind  = LINE_REG;
      last_line_index = rec.plan;
    end else begin
      fail($sformatf("MPCP frame with opcode %h", opcode));
    end
  endfunction

  // EVERY EDGE
  always @(posedge clk) begin
    tick++;
    if (!rst_n) begin
      // Outputs still hold their old values at the edge that samples the
      // reset, and a beat handed over there counts as sent for the client.
      if (cycle >= 0 || tick == 1) begin
        monitor_client();
        enter_reset();
      end else begin
        check_in_reset();
      end
      cycle = -1;
    end else begin
      cycle++;
      check_time();
      monitor_events();
      monitor_link_events();
      monitor_mac();
      monitor_descriptors();
      monitor_client();
      monitor_pma();
    end
    drive_client();
    drive_descriptors();
    if (tick > max_ticks)
      $fatal(1, "watchdog: %0d cycles without the end of test %s", max_ticks, test_name);
    ->edge_done;
  end

  `include "tb_ds_tests.svh"

endmodule
