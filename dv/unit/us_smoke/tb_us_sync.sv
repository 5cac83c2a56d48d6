module tb_us_sync;
  import bat_pkg::*;

  localparam int TOL_TQ = 2;
  localparam int BD_TOL = 4;
  localparam int LASER_ON = 4;
  localparam int SYNC_TQ = 6;
  localparam int LASER_OFF = 4;
  localparam int GUARD = 4;
  localparam int RESET_LEAD = 6;
  localparam int FIRST_TQ = 400;  // clear of the sweep
  localparam int MAX_BITS = 4_000_000;

  typedef enum int {
    OUT_OK,
    OUT_CUT,  // accepted, no end delimiter
    OUT_OVERLAP,  // accepted, truncated by the next delimiter
    OUT_UNEXPECTED,
    OUT_DEREG,
    OUT_LOST  // delimiter with too many errors
  } outcome_e;

  typedef struct {
    win_t     win;
    bit       sent;
    longint   bd_bit;       // absolute line bit of the delimiter's first bit
    int       data_blocks;
    int       bd_errors;
    int       ebd_errors;
    outcome_e outcome;
  } burst_t;

  typedef struct {
    logic [BLK_W-1:0] blk;
    blk_kind_e        kind;
    bit               cw_start;
  } exp_blk_t;

  typedef struct {
    burst_tag_t tag;
    exp_blk_t   blocks[$];
    outcome_e   outcome;
    longint     close_bit;
    longint     intact_end;  // line bits past this were overwritten by a later burst
    longint     latency;
  } exp_burst_t;

  // STIMULUS STATE
  bit line[];
  bit sd_line[];
  longint line_end;
  burst_t bursts[$];
  win_t windows[$];
  exp_burst_t expected[$];
  int exp_missed[$];
  tq_t exp_reset[$];
  int exp_events[EV_N];
  logic [LLID_N-1:0] llid_active;
  longint unsigned rng_state;
  int errors;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'(rand64() % longint'(hi - lo + 1));
  endfunction

  function automatic void put_block(longint at, logic [BLK_W-1:0] blk);
    for (int i = 0; i < BLK_W; i++) line[at+i] = blk[i];
  endfunction

  function automatic logic [BLK_W-1:0] flip_bits(logic [BLK_W-1:0] blk, int count);
    int pos[$];
    int p;
    while (pos.size() < count) begin
      p = rand_range(0, BLK_W - 1);
      if (!(p inside {pos})) pos.push_back(p);
    end
    foreach (pos[i]) blk[pos[i]] = ~blk[pos[i]];
    return blk;
  endfunction

  function automatic logic [BLK_W-1:0] random_block(logic [1:0] header);
    return {rand64(), header};
  endfunction

  function automatic ltime_t bit_time(longint at);
    ltime_t t;
    t.tq = tq_t'(at / BITS_PER_TQ);
    t.fifth = fifth_t'((at % BITS_PER_TQ) / BITS_PER_FIFTH);
    t.lbit = linebit_t'(at % BITS_PER_FIFTH);
    return t;
  endfunction

  function automatic int burst_tq(int data_blocks);
    int codewords;
    codewords = (data_blocks + CW_DATA - 1) / CW_DATA;
    return LASER_ON + SYNC_TQ + (2 * (data_blocks + CW_PAR * codewords + 2) + 4) / 5;
  endfunction

  // Windows follow each other with a random gap; returns the next free time
  function automatic tq_t add_window(tq_t at, int len, llid_t llid, bit disc, bit cancelled);
    win_t w;
    w.start = at;
    w.bd = at + tq_t'(LASER_ON + SYNC_TQ);
    w.stop = at + tq_t'(len);
    w.llid = llid;
    w.disc = disc;
    w.cancelled = cancelled;
    windows.push_back(w);
    exp_reset.push_back(w.start - tq_t'(RESET_LEAD));
    return w.stop + tq_t'(LASER_OFF + GUARD + rand_range(12, 30));
  endfunction

  // Lays a burst on the line and records what the receiver must make of it
  function automatic void lay_burst(burst_t b, win_t w);
    exp_burst_t e;
    longint at;
    int sync_blocks;
    int codewords;
    int left;
    int k;
    logic [BLK_W-1:0] blk;

    sync_blocks = (SYNC_TQ * BITS_PER_TQ) / BLK_W;
    at = b.bd_bit - longint'(sync_blocks * BLK_W);
    for (int i = 0; i < sync_blocks; i++) put_block(at + i * BLK_W, SYNC_PATTERN);
    put_block(b.bd_bit, flip_bits(BURST_DELIM, b.bd_errors));
    for (longint i = at - LASER_ON * BITS_PER_TQ; i < b.bd_bit; i++) sd_line[i] = 1'b1;

    e.tag = '{llid: w.llid, disc: w.disc, bd_time: bit_time(b.bd_bit), seed: '0};
    e.outcome = b.outcome;
    e.close_bit = longint'(w.stop + tq_t'(TOL_TQ)) * BITS_PER_TQ;
    e.intact_end = MAX_BITS;
    at = b.bd_bit + BLK_W;
    left = b.data_blocks;
    codewords = (b.data_blocks + CW_DATA - 1) / CW_DATA;
    for (int c = 0; c < codewords; c++) begin
      k = left > CW_DATA ? CW_DATA : left;
      left -= k;
      for (int i = 0; i < k; i++) begin
        blk = random_block(rand_range(0, 3) == 0 ? SH_CTRL : SH_DATA);
        put_block(at, blk);
        e.blocks.push_back('{blk, i == k - 1 ? BK_LAST_DATA : BK_DATA, i == 0});
        at += BLK_W;
      end
      for (int q = 0; q < CW_PAR; q++) begin
        blk = random_block(q == 0 || q == 3 ? SH_PAR0 : SH_PAR1);
        put_block(at, blk);
        e.blocks.push_back('{blk, BK_PARITY, 1'b0});
        at += BLK_W;
      end
    end
    put_block(at, flip_bits(BURST_END_DELIM, b.ebd_errors));
    for (longint i = b.bd_bit; i < at + BLK_W; i++) sd_line[i] = 1'b1;
    if (at + BLK_W > line_end) line_end = at + BLK_W;

    case (b.outcome)
      OUT_OK, OUT_CUT, OUT_OVERLAP: begin
        expected.push_back(e);
        exp_events[EV_BURST_OK]++;
        if (b.outcome == OUT_CUT) exp_events[EV_BURST_CUT]++;
        if (b.outcome == OUT_OVERLAP) exp_events[EV_COLLISION]++;
      end
      OUT_UNEXPECTED: exp_events[EV_BURST_UNEXPECTED]++;
      OUT_DEREG: exp_events[EV_BURST_DEREG]++;
      default: ;
    endcase
  endfunction

  // SCENARIO
  task automatic build();
    tq_t at;
    tq_t next;
    int len;
    int d;
    int off;
    longint bd;
    win_t w;
    burst_t b;
    int tol_bits;

    tol_bits = TOL_TQ * BITS_PER_TQ;
    line = new[MAX_BITS];
    sd_line = new[MAX_BITS];
    foreach (line[i]) line[i] = rand64() % 2 == 1;
    line_end = 0;
    llid_active = '1;
    llid_active[250] = 1'b0;
    at = tq_t'(FIRST_TQ);

    // Every bit offset in the word, tolerated errors in both delimiters
    for (int i = 0; i < PMA_W; i++) begin
      d = (i % 9 == 0) ? CW_DATA * rand_range(1, 3) : rand_range(1, 70);
      len = burst_tq(d);
      next = add_window(at, len, llid_t'(i), 1'b0, 1'b0);
      w = windows[$];
      bd = longint'(w.bd) * BITS_PER_TQ;
      off = int'(bd % PMA_W);
      bd = bd - longint'(off) + longint'(i);
      if (bd < longint'(w.bd) * BITS_PER_TQ - tol_bits) bd += PMA_W;
      b = '{w, 1'b1, bd, d, rand_range(0, BD_TOL), rand_range(0, BD_TOL), OUT_OK};
      lay_burst(b, w);
      at = next;
    end

    // Landing at the tolerance edges, at every block count mod 5
    for (int i = 0; i < 20; i++) begin
      d = 10 + i;
      len = burst_tq(d);
      next = add_window(at, len, llid_t'(i), 1'b0, 1'b0);
      w = windows[$];
      bd = longint'(w.bd) * BITS_PER_TQ;
      case (i % 4)
        0: b = '{w, 1'b1, bd - tol_bits, d, 0, 0, OUT_OK};
        1: b = '{w, 1'b1, bd + tol_bits, d, 0, 0, OUT_OK};
        2: b = '{w, 1'b1, bd + tol_bits + 1, d, 0, 0, OUT_UNEXPECTED};
        default: b = '{w, 1'b1, bd - tol_bits - 1, d, 0, 0, OUT_UNEXPECTED};
      endcase
      if (b.outcome == OUT_UNEXPECTED) exp_missed.push_back(int'(w.llid));
      lay_burst(b, w);
      at = next;
    end

    // One bit error too many in the delimiter
    for (int i = 0; i < 3; i++) begin
      d = rand_range(5, 40);
      next = add_window(at, burst_tq(d), 8'd200, 1'b0, 1'b0);
      w = windows[$];
      b = '{w, 1'b1, longint'(w.bd) * BITS_PER_TQ + rand_range(0, 300), d, BD_TOL + 1, 0, OUT_LOST};
      exp_missed.push_back(200);
      lay_burst(b, w);
      at = next;
    end

    // No end delimiter, so the burst is cut at the window end
    for (int i = 0; i < 3; i++) begin
      d = rand_range(20, 60);
      next = add_window(at, burst_tq(d) + 6, 8'd201, 1'b0, 1'b0);
      w = windows[$];
      b = '{w, 1'b1, longint'(w.bd) * BITS_PER_TQ + rand_range(0, 131), d, 0, BD_TOL + 3, OUT_CUT};
      lay_burst(b, w);
      at = next;
    end

    // Window closing before the second block after the delimiter starts, in
    // a discovery window and in a unicast window that ends at its expected
    // delimiter. The close takes each of the four positions a TQ boundary
    // can have in a PMA word.
    for (int i = 0; i < 40; i++) begin
      len = (i % 2 == 0) ? 40 : LASER_ON + SYNC_TQ;
      at += tq_t'((i / 10 + 4 - int'((at + tq_t'(len + TOL_TQ)) % 4)) % 4);
      next = add_window(at, len, (i % 2 == 0) ? 8'd0 : 8'd202, i % 2 == 0, 1'b0);
      w  = windows[$];
      bd = longint'(w.stop + tq_t'(TOL_TQ)) * BITS_PER_TQ - longint'(BLK_W + 1 + 7 * (i % 10));
      b  = '{w, 1'b1, bd, 8, 0, BD_TOL + 3, OUT_CUT};
      lay_burst(b, w);
      at = next;
    end

    // Inactive LLID, cancelled windows, and a delimiter between windows
    next = add_window(at, burst_tq(12), 8'd250, 1'b0, 1'b0);
    w = windows[$];
    b = '{w, 1'b1, longint'(w.bd) * BITS_PER_TQ + 40, 12, 0, 0, OUT_DEREG};
    lay_burst(b, w);
    at = next;

    next = add_window(at, burst_tq(12), 8'd5, 1'b0, 1'b1);
    at = next;

    next = add_window(at, burst_tq(12), 8'd6, 1'b0, 1'b1);
    w = windows[$];
    b = '{w, 1'b1, longint'(w.bd) * BITS_PER_TQ + 70, 12, 0, 0, OUT_UNEXPECTED};
    lay_burst(b, w);
    at = next;

    w  = '{start: at, bd: at + 10, stop: at + 40, llid: 8'd9, disc: 1'b0, cancelled: 1'b0};
    b  = '{w, 1'b1, longint'(w.bd) * BITS_PER_TQ + 3, 8, 0, 0, OUT_UNEXPECTED};
    lay_burst(b, w);
    at   = at + 60;

    next = add_window(at, burst_tq(12), 8'd10, 1'b0, 1'b0);
    exp_missed.push_back(10);
    at = next;

    // Discovery window: three separate bursts, then two that overlap, then
    // signal detect with no delimiter
    next = add_window(at, 400, 8'd0, 1'b1, 1'b0);
    w = windows[$];
    bd = longint'(w.start + 20) * BITS_PER_TQ + 17;
    for (int i = 0; i < 3; i++) begin
      b = '{w, 1'b1, bd, 15 + i * 9, 1, 1, OUT_OK};
      lay_burst(b, w);
      bd += longint'(burst_tq(b.data_blocks) + 12) * BITS_PER_TQ + 51;
    end
    b = '{w, 1'b1, bd, 40, 0, 0, OUT_OVERLAP};
    lay_burst(b, w);
    bd += 30 * BLK_W + 7;
    b = '{w, 1'b1, bd, 20, 0, 0, OUT_OK};
    lay_burst(b, w);
    expected[expected.size()-2].intact_end = bd - longint'((SYNC_TQ * BITS_PER_TQ) / BLK_W * BLK_W);
    bd += longint'(burst_tq(20) + 15) * BITS_PER_TQ;
    for (longint i = bd; i < bd + 3000; i++) sd_line[i] = 1'b1;
    exp_events[EV_COLLISION]++;
    at = next;

    // Tail: one ordinary burst after the discovery window
    next = add_window(at, burst_tq(30), 8'd42, 1'b0, 1'b0);
    w = windows[$];
    b = '{w, 1'b1, longint'(w.bd) * BITS_PER_TQ + 99, 30, 2, 2, OUT_OK};
    lay_burst(b, w);
    at = next;

    exp_events[EV_BURST_MISSED] = exp_missed.size();
    line_end = longint'(at + 40) * BITS_PER_TQ;
  endtask

  // DUT
  logic clk;
  logic rst_n;
  cfg_t cfg;
  time_t now;
  logic sweep_busy;
  logic [PMA_W-1:0] pma_data;
  logic pma_sd;
  logic pma_rx_reset;
  logic win_valid;
  win_t win;
  logic win_pop;
  us_slot_t [SLOTS-1:0] slot;
  burst_tag_t tag;
  logic missed_valid;
  llid_t missed_llid;
  evt_vec_t evt;

  bat_us_sync u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_now         (now),
      .i_sweep_busy  (sweep_busy),
      .i_pma_data    (pma_data),
      .i_pma_sd      (pma_sd),
      .o_pma_rx_reset(pma_rx_reset),
      .i_llid_active (llid_active),
      .i_win_valid   (win_valid),
      .i_win         (win),
      .o_win_pop     (win_pop),
      .o_slot        (slot),
      .o_tag         (tag),
      .o_missed_valid(missed_valid),
      .o_missed_llid (missed_llid),
      .o_evt         (evt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // LINE AND TIME
  longint cycle;
  int list_wait;

  always_comb begin
    longint base;
    base = cycle * PMA_W;
    now.tq = tq_t'(base / BITS_PER_TQ);
    now.fifth = fifth_t'((base % BITS_PER_TQ) / BITS_PER_FIFTH);
    for (int i = 0; i < PMA_W; i++) pma_data[i] = (base + i < MAX_BITS) ? line[base+i] : 1'b0;
    pma_sd = (base < MAX_BITS) ? sd_line[base] : 1'b0;
    sweep_busy = cycle < 256;
  end

  // The list shows its next head three cycles after a pop
  always_comb begin
    win_valid = rst_n && windows.size() != 0 && list_wait == 0;
    win = windows.size() != 0 ? windows[0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_wait <= 0;
    end else if (win_pop) begin
      if (!win_valid) begin
        $error("pop with no head");
        errors++;
      end
      void'(windows.pop_front());
      list_wait <= 3;
    end else if (list_wait != 0) begin
      list_wait <= list_wait - 1;
    end
  end

  // MONITOR
  exp_burst_t got[$];
  bit got_open;
  int got_missed[$];
  int got_events[EV_N];
  tq_t got_reset[$];
  bit reset_prev;
  int reset_len;

  task automatic take_slot(us_slot_t s);
    exp_burst_t e;
    if (!s.valid) return;
    if (s.burst_start) begin
      if (got_open) begin
        $error("burst start inside a burst");
        errors++;
      end
      e.tag = tag;
      e.latency = cycle - bd_bit_of(e) / PMA_W;
      got.push_back(e);
      got_open = 1'b1;
    end
    if (!got_open) begin
      $error("block outside a burst");
      errors++;
      return;
    end
    got[$].blocks.push_back('{s.blk, s.kind, s.cw_start});
    if (s.burst_end) got_open = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      take_slot(slot[0]);
      take_slot(slot[1]);
      if (missed_valid) got_missed.push_back(int'(missed_llid));
      for (int i = 0; i < EV_N; i++) if (evt[i]) got_events[i]++;
      if (pma_rx_reset && !reset_prev) got_reset.push_back(now.tq);
      if (pma_rx_reset) reset_len++;
      else if (reset_prev) begin
        if (reset_len != 8) begin
          $error("receiver reset lasted %0d cycles", reset_len);
          errors++;
        end
        reset_len = 0;
      end
      reset_prev = pma_rx_reset;
    end
  end

  // CHECKS
  function automatic blk_kind_e plain_kind(int index);
    int pos;
    pos = index % CW_BLKS;
    if (pos == CW_DATA - 1) return BK_LAST_DATA;
    if (pos >= CW_DATA) return BK_PARITY;
    return BK_DATA;
  endfunction

  function automatic longint bd_bit_of(exp_burst_t e);
    return longint'(e.tag.bd_time.tq) * BITS_PER_TQ + BITS_PER_FIFTH * e.tag.bd_time.fifth
        + e.tag.bd_time.lbit;
  endfunction

  task automatic check_burst(int n, exp_burst_t e, exp_burst_t g);
    int last;
    longint last_bit;
    if (g.tag.llid != e.tag.llid || g.tag.disc != e.tag.disc || g.tag.bd_time != e.tag.bd_time) begin
      $error("burst %0d: tag llid %0d disc %0d time %0d.%0d.%0d, expected %0d %0d %0d.%0d.%0d", n,
             g.tag.llid, g.tag.disc, g.tag.bd_time.tq, g.tag.bd_time.fifth, g.tag.bd_time.lbit,
             e.tag.llid, e.tag.disc, e.tag.bd_time.tq, e.tag.bd_time.fifth, e.tag.bd_time.lbit);
      errors++;
    end
    if (g.tag.seed != cfg.us_seed) begin
      $error("burst %0d: seed differs from the configuration", n);
      errors++;
    end
    if (e.outcome == OUT_OK) begin
      if (g.blocks.size() != e.blocks.size()) begin
        $error("burst %0d: %0d blocks, expected %0d", n, g.blocks.size(), e.blocks.size());
        errors++;
        return;
      end
      foreach (e.blocks[i]) begin
        if (g.blocks[i] != e.blocks[i]) begin
          $error("burst %0d block %0d: kind %0d cw_start %0d, expected %0d %0d%s", n, i,
                 g.blocks[i].kind, g.blocks[i].cw_start, e.blocks[i].kind, e.blocks[i].cw_start,
                 g.blocks[i].blk == e.blocks[i].blk ? "" : ", data differs");
          errors++;
          return;
        end
      end
      return;
    end

    // Truncated: a prefix of the burst, plain codeword kinds, ending on data
    last = g.blocks.size() - 1;
    if (last < 0 || g.blocks[last].kind == BK_PARITY) begin
      $error("burst %0d: truncated burst does not end on a data block", n);
      errors++;
      return;
    end
    foreach (g.blocks[i]) begin
      last_bit = bd_bit_of(e) + BLK_W * (i + 2);
      if (g.blocks[i].kind != plain_kind(
              i
          ) || g.blocks[i].cw_start != (i % CW_BLKS == 0) || (i < e.blocks.size(
              ) && last_bit <= e.intact_end && g.blocks[i].blk != e.blocks[i].blk)) begin
        $error("burst %0d block %0d: truncated burst differs from the line", n, i);
        errors++;
        return;
      end
    end
    if (e.outcome == OUT_CUT) begin
      last_bit = bd_bit_of(e) + BLK_W * (last + 1);
      if (last_bit > e.close_bit || last_bit < e.close_bit - 8 * BLK_W) begin
        $error("burst %0d: cut at line bit %0d, window closes at %0d", n, last_bit, e.close_bit);
        errors++;
      end
      for (int i = last + 1; bd_bit_of(e) + BLK_W * (i + 1) <= e.close_bit; i++) begin
        if (plain_kind(i) != BK_PARITY) begin
          $error("burst %0d: data block %0d started before the close but was cut", n, i);
          errors++;
        end
      end
    end
  endtask

  initial begin
    longint cycles;
    win_t   saved  [$];
    if (!$value$plusargs("seed=%d", rng_state)) rng_state = {$urandom(), $urandom()};
    rng_state = rng_state * 64'h9E37_79B9_7F4A_7C15 + 1;
    errors = 0;
    build();

    cfg = '0;
    cfg.win_tol = 8'(TOL_TQ);
    cfg.bd_tol = 4'(BD_TOL);
    cfg.rx_reset_lead = 16'(RESET_LEAD);
    cfg.us_seed = 58'h2AB_CDEF_0123_4567;
    for (int i = 0; i < expected.size(); i++) expected[i].tag.seed = cfg.us_seed;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);

    // Reset in mid-traffic, then the whole line again from the start
    saved = windows;
    rst_n <= 1'b1;
    repeat (rand_range(1000, 6000)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    windows = saved;
    got.delete();
    got_open = 1'b0;
    got_missed.delete();
    got_reset.delete();
    foreach (got_events[i]) got_events[i] = 0;
    reset_prev = 1'b0;
    reset_len  = 0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    cycles = line_end / PMA_W + 40;
    while (cycle < cycles) @(posedge clk);

    // Bursts
    if (got.size() != expected.size()) begin
      $error("%0d bursts out, expected %0d", got.size(), expected.size());
      errors++;
    end
    for (int i = 0; i < expected.size() && i < got.size(); i++) check_burst(i, expected[i], got[i]);

    // Missed windows and events
    if (got_missed != exp_missed) begin
      $error("missed windows %p, expected %p", got_missed, exp_missed);
      errors++;
    end
    foreach (exp_events[i]) begin
      if (got_events[i] != exp_events[i]) begin
        $error("event %0d pulsed %0d times, expected %0d", i, got_events[i], exp_events[i]);
        errors++;
      end
    end

    // One receiver reset per window, in the first cycle at its time
    if (got_reset != exp_reset) begin
      $error("receiver resets at %p, expected %p", got_reset, exp_reset);
      errors++;
    end

    // Fixed latency from the word holding the delimiter to the first block out
    foreach (got[i]) begin
      if (got[i].latency != got[0].latency) begin
        $error("burst %0d: latency %0d cycles, burst 0 had %0d", i, got[i].latency, got[0].latency);
        errors++;
      end
    end
    if (got.size() != 0) $display("tb_us_sync: latency %0d cycles", got[0].latency);

    $display("tb_us_sync: %0d bursts, %0d windows, %0d cycles, %0d errors", got.size(),
             exp_reset.size(), cycles, errors);
    if (errors != 0) $fatal(1, "tb_us_sync: FAILED");
    $display("tb_us_sync: PASSED");
    $finish;
  end

endmodule
