// Comma lock and gearbox of the 1.25 Gb/s receiver.
module bat_us1g_pcs_align
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input time_t                   i_now,
    input logic  [UI_PER_WORD-1:0] i_data,
    input logic                    i_rate1g,
    input logic                    i_rx_reset,
    input logic                    i_sd,

    input logic i_lost,  // lock was lost at the delineation stage

    output us1g_cg_t   [CG_PER_CYCLE-1:0] o_cg,
    output us1g_word_t                    o_word
);

  localparam int W = UI_PER_WORD;

  localparam logic [CG_W-1:0] K28_5_N = cg_encode(K28_5, 1'b1, 1'b0);
  localparam logic [CG_W-1:0] K28_5_P = cg_encode(K28_5, 1'b1, 1'b1);
  localparam logic [CG_W-1:0] D5_6 = cg_encode(8'hC5, 1'b0, 1'b0);  // same in both columns
  localparam logic [CG_W-1:0] D16_2_N = cg_encode(8'h50, 1'b0, 1'b0);
  localparam logic [CG_W-1:0] D16_2_P = cg_encode(8'h50, 1'b0, 1'b1);

  // INPUT
  logic [W-1:0] word0_r;
  logic [W-1:0] word1_r;
  time_t time0_r;
  logic examine0_r;  // examined and signal detect high
  logic examine1_r;
  logic on0_r;  // examined, whatever signal detect says
  logic on1_r;
  logic sd1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word0_r    <= '0;
      word1_r    <= '0;
      time0_r    <= '0;
      examine0_r <= 1'b0;
      examine1_r <= 1'b0;
      on0_r      <= 1'b0;
      on1_r      <= 1'b0;
      sd1_r      <= 1'b0;
    end else begin
      word0_r    <= i_data;
      word1_r    <= word0_r;
      time0_r    <= i_now;
      examine0_r <= i_rate1g && !i_rx_reset && i_sd;
      examine1_r <= examine0_r;
      on0_r      <= i_rate1g && !i_rx_reset;
      on1_r      <= on0_r;
      sd1_r      <= examine0_r;
    end
  end

  logic [2*W-1:0] pair;
  logic [2*W+CG_W-1:0] pair_wide;  // reads past the top give zero
  assign pair = {word0_r, word1_r};
  assign pair_wide = {{CG_W{1'b0}}, pair};

  // COMMA SEARCH
  // Code-group patterns at the 16 positions that end in the new word. A
  // window that reaches into a word that was not examined matches nothing.
  logic [W-1:0] k_n;
  logic [W-1:0] k_p;
  logic [W-1:0] d56;
  logic [W-1:0] d162_n;
  logic [W-1:0] d162_p;
  logic [W-1:0] k_n_r;
  logic [W-1:0] k_p_r;
  logic [W-1:0] unit;  // K28.5 and a matching idle byte end here
  logic [W-1:0] unit_r;
  logic [W-1:0] unit2_r;
  logic [W-1:0] lock_at;

  always_comb begin
    logic [CG_W-1:0] group;
    logic ok;
    for (int q = 0; q < W; q++) begin
      group = pair[W-CG_W+1+q+:CG_W];
      ok = examine0_r && (q >= CG_W - 1 || examine1_r);
      k_n[q] = ok && group == K28_5_N;
      k_p[q] = ok && group == K28_5_P;
      d56[q] = ok && group == D5_6;
      d162_n[q] = ok && group == D16_2_N;
      d162_p[q] = ok && group == D16_2_P;
    end
  end

  // K28.5- leaves positive disparity and K28.5+ negative
  always_comb begin
    logic [2*W-1:0] kn_ext;
    logic [2*W-1:0] kp_ext;
    logic [3*W-1:0] unit_ext;
    kn_ext = {k_n, k_n_r};
    kp_ext = {k_p, k_p_r};
    for (int q = 0; q < W; q++) begin
      unit[q] = (kn_ext[q+W-CG_W] && (d56[q] || d162_p[q]))
          || (kp_ext[q+W-CG_W] && (d56[q] || d162_n[q]));
    end
    unit_ext = {unit, unit_r, unit2_r};
    for (int q = 0; q < W; q++) begin
      lock_at[q] = unit_ext[q+2*W-CG_W] && unit_ext[q+2*W-3*CG_W] && (k_n[q] || k_p[q]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_n_r   <= '0;
      k_p_r   <= '0;
      unit_r  <= '0;
      unit2_r <= '0;
    end else begin
      k_n_r   <= k_n;
      k_p_r   <= k_p;
      unit_r  <= unit;
      unit2_r <= unit_r;
    end
  end

  // Lowest position of the third K28.5. A K28.5 that ends at bit 0 to 5
  // leaves the next code-group whole in this word. That code-group is skipped,
  // so the running disparity at the start is taken after it.
  logic         lock_found;
  logic [  3:0] lock_pos;
  logic         lock_rd;
  logic [W-1:0] rd_at;

  always_comb begin
    for (int q = 0; q < W; q++) begin
      if (q <= 5) rd_at[q] = cg_rd(pair_wide[W+q+1+:CG_W], k_n[q]);
      else rd_at[q] = k_n[q];
    end
  end

  always_comb begin
    lock_found = 1'b0;
    lock_pos   = '0;
    lock_rd    = 1'b0;
    for (int q = W - 1; q >= 0; q--) begin
      if (lock_at[q]) begin
        lock_found = 1'b1;
        lock_pos   = 4'(q);
        lock_rd    = rd_at[q];
      end
    end
  end

  // LOCK AT THE THIRD K28.5
  // A lock at bit 0 to 5 skips the idle byte after the K28.5
  logic [3:0] found_left;
  logic       found_even;

  assign found_left = lock_pos <= 4'd5 ? 4'd5 - lock_pos : 4'd15 - lock_pos;
  assign found_even = lock_pos <= 4'd5;

  // SHADOW GEARBOX
  // The delineation reports a lost lock LOST_DELAY cycles after this stage
  // took the word that lost it, and the words between went out at the old
  // alignment. The shadow runs the gearbox from the newest lock found in
  // those words, so that a burst that locks there starts with the word in
  // which the loss is known and its first start is not missed. A word in
  // which the search does not run drops it, as it would end a locked burst.
  localparam int LOST_DELAY = 5;

  logic       shadow_r;  // a lock found within the last LOST_DELAY - 1 words
  logic [2:0] shadow_age_r;
  logic [3:0] shadow_left_r;
  logic       shadow_even_r;
  logic       shadow_rd_r;
  logic       shadow_two;
  logic [3:0] shadow_left;
  logic       shadow_even;
  logic       shadow_rd;
  logic       shadow_rd_first;
  logic [5:0] shadow_first;

  assign shadow_two = shadow_left_r >= 4'd4;
  assign shadow_left = shadow_two ? shadow_left_r - 4'd4 : shadow_left_r + 4'd6;
  assign shadow_even = shadow_two ? shadow_even_r : !shadow_even_r;
  assign shadow_first = 6'(W) - 6'(shadow_left_r);
  assign shadow_rd_first = cg_rd(pair_wide[shadow_first+:CG_W], shadow_rd_r);
  assign shadow_rd = shadow_two ? cg_rd(
      pair_wide[shadow_first+6'(CG_W)+:CG_W], shadow_rd_first
  ) : shadow_rd_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r      <= 1'b0;
      shadow_age_r  <= '0;
      shadow_left_r <= '0;
      shadow_even_r <= 1'b0;
      shadow_rd_r   <= 1'b0;
    end else if (lock_found) begin
      shadow_r      <= 1'b1;
      shadow_age_r  <= 3'd1;
      shadow_left_r <= found_left;
      shadow_even_r <= found_even;
      shadow_rd_r   <= lock_rd;
    end else if (shadow_r) begin
      shadow_r      <= examine0_r && shadow_age_r < 3'(LOST_DELAY - 1);
      shadow_age_r  <= shadow_age_r + 3'd1;
      shadow_left_r <= shadow_left;
      shadow_even_r <= shadow_even;
      shadow_rd_r   <= shadow_rd;
    end
  end

  // GEARBOX
  // left_r counts the UI of the previous word not yet taken. A lock leaves
  // 15 - q of them, and when those hold a whole code-group (the idle byte of
  // the third /I/) it is skipped, so that no word brings three.
  logic       lock_r;
  logic [3:0] left_r;
  logic       even_r;  // the next code-group is at an even position
  logic       burst_r;
  logic       start_r;  // the next word starts a burst
  logic       start_rd_r;
  logic       take;
  logic       lock_now;
  logic       relock;  // the shadow takes over in this word
  logic       two;

  // A lock found in the word of the loss is newer than the shadow and wins
  assign lock_now = lock_found && (!lock_r || i_lost);
  assign relock = i_lost && shadow_r && examine0_r && !lock_found;
  assign take = lock_r && examine0_r;
  assign two = left_r >= 4'd4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r     <= 1'b0;
      left_r     <= '0;
      even_r     <= 1'b0;
      burst_r    <= 1'b0;
      start_r    <= 1'b0;
      start_rd_r <= 1'b0;
    end else begin
      start_r <= 1'b0;
      if (lock_now) begin
        lock_r     <= 1'b1;
        start_r    <= 1'b1;
        start_rd_r <= lock_rd;
        burst_r    <= !burst_r;
        left_r     <= found_left;
        even_r     <= found_even;
      end else if (relock) begin
        lock_r  <= 1'b1;
        burst_r <= !burst_r;
        left_r  <= shadow_left;
        even_r  <= shadow_even;
      end else if (i_lost || (lock_r && !examine0_r)) begin
        lock_r <= 1'b0;
      end else if (take) begin
        left_r <= two ? left_r - 4'd4 : left_r + 4'd6;
        even_r <= two ? even_r : !even_r;
      end
    end
  end

  // Code-groups at the locked alignment and at the shadow's
  us1g_cg_t [CG_PER_CYCLE-1:0] cg_locked;
  us1g_cg_t [CG_PER_CYCLE-1:0] cg_shadow;
  us1g_cg_t [CG_PER_CYCLE-1:0] cg;

  always_comb begin
    logic [5:0] first;
    logic [5:0] second;
    first = 6'(W) - 6'(left_r);
    second = first + 6'(CG_W);
    cg_locked[0].valid = take;
    cg_locked[0].raw = pair_wide[first+:CG_W];
    cg_locked[0].even = even_r;
    cg_locked[0].burst = burst_r;
    cg_locked[0].rel = -REL_W'(left_r);
    cg_locked[1].valid = take && two;
    cg_locked[1].raw = pair_wide[second+:CG_W];
    cg_locked[1].even = !even_r;
    cg_locked[1].burst = burst_r;
    cg_locked[1].rel = REL_W'(CG_W) - REL_W'(left_r);
  end

  always_comb begin
    cg_shadow[0].valid = 1'b1;
    cg_shadow[0].raw   = pair_wide[shadow_first+:CG_W];
    cg_shadow[0].even  = shadow_even_r;
    cg_shadow[0].burst = !burst_r;
    cg_shadow[0].rel   = -REL_W'(shadow_left_r);
    cg_shadow[1].valid = shadow_two;
    cg_shadow[1].raw   = pair_wide[shadow_first+6'(CG_W)+:CG_W];
    cg_shadow[1].even  = !shadow_even_r;
    cg_shadow[1].burst = !burst_r;
    cg_shadow[1].rel   = REL_W'(CG_W) - REL_W'(shadow_left_r);
  end

  assign cg = relock ? cg_shadow : cg_locked;

  // WORD MARKERS
  us1g_word_t word;

  always_comb begin
    word.start = start_r || relock;
    word.rd = relock ? shadow_rd_r : start_rd_r;
    word.finish = lock_r && !examine0_r;
    word.count = {cg[1].valid, cg[0].valid && !cg[1].valid};
    word.sd_rise = examine0_r && !sd1_r;
    word.sd_fall = on0_r && on1_r && sd1_r && !examine0_r;
    word.word_time = time0_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cg   <= '0;
      o_word <= '0;
    end else begin
      o_cg   <= cg;
      o_word <= word;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_left_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) left_r <= 4'd9)
  else $error("bat_us1g_pcs_align: gearbox holds more than a code-group");

  a_second_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cg[1].valid |-> cg[0].valid)
  else $error("bat_us1g_pcs_align: second code-group without a first");

  a_start_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r |-> lock_r || i_lost)
  else $error("bat_us1g_pcs_align: a burst started without lock");

  a_relock_after_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) relock |-> shadow_age_r != '0
      && shadow_age_r < 3'(LOST_DELAY))
  else $error("bat_us1g_pcs_align: the shadow took over from a lock too old to count");
`endif

endmodule
