// Block alignment, end delimiter look-ahead and burst truncation.
module bat_us_sync_align
  import bat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [PMA_W-1:0] i_word,
    input logic [      3:0] i_tol,

    // Commands from the window check
    input logic             i_start,
    input logic       [7:0] i_start_shift,
    input logic       [1:0] i_start_wid,
    input burst_tag_t       i_start_tag,
    input logic             i_close,
    input logic       [1:0] i_close_wid,
    input logic       [2:0] i_close_over,

    output logic o_busy,

    output us_slot_t   [SLOTS-1:0] o_slot,
    output burst_tag_t             o_tag,

    output logic o_evt_cut,
    output logic o_evt_collision
);

  localparam int STAGES = 6;  // aligned pair, four look-ahead pairs, output
  localparam int LOOK = 5;  // stages that end events may still rewrite
  localparam int POS_W = 5;
  localparam logic [POS_W-1:0] POS_LAST = POS_W'(CW_BLKS - 1);
  localparam logic [POS_W-1:0] POS_LAST_DATA = POS_W'(CW_DATA - 1);
  localparam logic [POS_W-1:0] POS_EBD_MIN = POS_W'(CW_PAR + 1);

  typedef struct packed {
    logic           live;   // latest pair of a burst that has not ended
    logic           first;  // pair 0 of its burst
    logic [1:0]     bid;
    logic [1:0]     wid;
    us_slot_t [1:0] slot;
  } pair_t;

  function automatic logic [POS_W-1:0] pos_step(input logic [POS_W-1:0] pos);
    return (pos == POS_LAST) ? '0 : pos + 1'b1;
  endfunction

  function automatic blk_kind_e count_kind(input logic [POS_W-1:0] pos);
    if (pos == POS_LAST_DATA) return BK_LAST_DATA;
    if (pos > POS_LAST_DATA) return BK_PARITY;
    return BK_DATA;
  endfunction

  function automatic logic [6:0] popcount(input logic [BLK_W-1:0] bits);
    logic [6:0] count;
    count = '0;
    for (int i = 0; i < BLK_W; i++) count = count + 7'(bits[i]);
    return count;
  endfunction

  logic [3:0] tol;

  assign tol = (i_tol > 4'(BD_TOL_MAX)) ? 4'(BD_TOL_MAX) : i_tol;

  // LOCK STAGE
  logic [PMA_W-1:0] hist1_r;
  logic [PMA_W-1:0] hist2_r;
  logic lock_r;
  logic [7:0] shift_r;
  logic [1:0] bid_r;
  logic [1:0] wid_r;
  logic [POS_W-1:0] pos_r;

  logic lock;
  logic [7:0] shift;
  logic [1:0] bid;
  logic [1:0] wid;
  logic [POS_W-1:0] pos0;
  logic [POS_W-1:0] pos1;
  logic [3*PMA_W-1:0] window;
  logic [PMA_W-1:0] aligned;
  logic kill;

  assign lock = i_start || lock_r;
  assign shift = i_start ? i_start_shift : shift_r;
  assign bid = i_start ? bid_r + 1'b1 : bid_r;
  assign wid = i_start ? i_start_wid : wid_r;
  assign pos0 = i_start ? '0 : pos_r;
  assign pos1 = pos_step(pos0);
  assign window = {i_word, hist1_r, hist2_r};
  assign aligned = PMA_W'(window >> shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist1_r <= '0;
      hist2_r <= '0;
      lock_r  <= 1'b0;
      shift_r <= '0;
      bid_r   <= '0;
      wid_r   <= '0;
      pos_r   <= '0;
    end else begin
      hist1_r <= i_word;
      hist2_r <= hist1_r;
      lock_r  <= lock && !kill;
      shift_r <= shift;
      bid_r   <= bid;
      wid_r   <= wid;
      pos_r   <= pos_step(pos1);
    end
  end

  // PAIR PIPELINE
  pair_t stage_r[STAGES];
  burst_tag_t tag_r[STAGES];
  logic [POS_W-1:0] apos_r[2];  // codeword positions of the pair in stage 0
  logic [7:0] ashift_r;  // its offset from the start of the older word
  pair_t entering;

  always_comb begin
    entering = '0;
    entering.live = 1'b1;
    entering.first = i_start;
    entering.bid = bid;
    entering.wid = wid;
    for (int j = 0; j < SLOTS; j++) begin
      entering.slot[j].valid = lock && !kill;
      entering.slot[j].blk = aligned[j*BLK_W+:BLK_W];
      entering.slot[j].kind = count_kind(j == 0 ? pos0 : pos1);
      entering.slot[j].cw_start = (j == 0 ? pos0 : pos1) == '0;
      entering.slot[j].burst_start = i_start && j == 0;
      entering.slot[j].burst_end = 1'b0;
    end
  end

  // END DELIMITER
  // It can follow only a whole last codeword of at least one data block, so
  // codeword positions 1 to 4 and the first block of a burst are never tested.
  /* verilator lint_off UNUSEDSIGNAL */
  pair_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] ebd_at;
  logic ebd;
  logic ebd_slot;

  assign head = stage_r[0];

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      ebd_at[j] = head.slot[j].valid && (apos_r[j] >= POS_EBD_MIN || (apos_r[j] == '0 && !head.first))
          && popcount(head.slot[j].blk ^ BURST_END_DELIM) <= 7'(tol);
    end
  end

  // TRUNCATION
  // A burst is cut when its window closes, and an unfinished burst is
  // truncated when the next one reaches stage 0. It then ends on its latest
  // data block that started by the close, so the decoder sees an unfinished
  // codeword. Ages count blocks in stages 0 to 4, oldest first.
  function automatic int age(input int stage, input int slot);
    return 2 * (LOOK - 1 - stage) + slot;
  endfunction

  localparam int AGE_HEAD = 2 * (LOOK - 1);
  localparam int AGE_W = 4;

  /* verilator lint_off UNUSEDSIGNAL */
  pair_t older;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cut_pending_r;
  logic [1:0] cut_bid_r;
  logic [AGE_W-1:0] cut_limit_r;
  logic old_open;
  logic close_head;
  logic cut_head;
  logic trunc;
  logic [1:0] trunc_bid;
  logic signed [9:0] close_room;
  logic [AGE_W-1:0] close_limit;
  logic [AGE_W-1:0] trunc_limit;

  assign older = stage_r[1];
  assign old_open = head.first && older.live && (older.slot[0].valid || older.slot[1].valid);
  assign close_head = i_close && head.slot[0].valid && head.wid == i_close_wid;
  assign cut_head = head.slot[0].valid && !head.first
      && (close_head || (cut_pending_r && head.bid == cut_bid_r));
  assign trunc = old_open || cut_head;
  assign trunc_bid = old_open ? older.bid : head.bid;
  assign ebd = ebd_at != '0 && !cut_head;
  assign ebd_slot = !ebd_at[0];

  // Bits from the start of the head's first block to the close, and from it
  // the oldest age that may still be kept
  assign close_room = 10'sd132 - 10'sd33 * $signed(
      {7'd0, i_close_over}
  ) - $signed(
      {2'd0, ashift_r}
  );

  always_comb begin
    if (close_room >= 0) close_limit = AGE_W'(AGE_HEAD);
    else if (close_room >= -10'sd66) close_limit = AGE_W'(AGE_HEAD - 1);
    else if (close_room >= -10'sd132) close_limit = AGE_W'(AGE_HEAD - 2);
    else close_limit = AGE_W'(AGE_HEAD - 3);
  end

  always_comb begin
    if (old_open) trunc_limit = AGE_W'(age(1, 1));
    else if (close_head) trunc_limit = close_limit;
    else trunc_limit = cut_limit_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_pending_r   <= 1'b0;
      cut_bid_r       <= '0;
      cut_limit_r     <= '0;
      o_evt_cut       <= 1'b0;
      o_evt_collision <= 1'b0;
    end else begin
      cut_pending_r   <= head.first && close_head;
      cut_bid_r       <= head.bid;
      cut_limit_r     <= close_limit - AGE_W'(SLOTS);
      o_evt_cut       <= trunc && !(old_open && older.wid == head.wid);
      o_evt_collision <= old_open && older.wid == head.wid;
    end
  end

  // CODEWORD END AT A CUT
  // A shortened last codeword's parity reads as data by position until the
  // end delimiter marks it. A cut in or just after its fourth parity block
  // finds it by the four parity headers instead, so the whole codeword is kept.
  logic [2*LOOK-1:0] own;
  logic [2*LOOK-1:0] opens;
  logic [1:0] header[2*LOOK];
  logic [2*LOOK-1:0] cw_end;
  logic cw_found;
  logic [AGE_W-1:0] cw_age;

  always_comb begin
    for (int k = 0; k < LOOK; k++) begin
      for (int j = 0; j < SLOTS; j++) begin
        own[age(k, j)] = stage_r[k].slot[j].valid && stage_r[k].bid == trunc_bid;
        opens[age(k, j)] = stage_r[k].slot[j].cw_start;
        header[age(k, j)] = stage_r[k].slot[j].blk[1:0];
      end
    end
    cw_end = '0;
    for (int i = CW_PAR; i < 2 * LOOK; i++) begin
      cw_end[i] = (&own[i-CW_PAR+:CW_PAR+1]) && !opens[i-3] && header[i-3] == SH_PAR0
          && header[i-2] == SH_PAR1 && header[i-1] == SH_PAR1 && header[i] == SH_PAR0;
    end

    // The latest block that started by the close, or the one before it
    cw_found = 1'b0;
    cw_age   = '0;
    for (int i = CW_PAR; i < 2 * LOOK; i++) begin
      if (cut_head && cw_end[i] && (AGE_W'(i) == trunc_limit || AGE_W'(i + 1) == trunc_limit)) begin
        cw_found = 1'b1;
        cw_age   = AGE_W'(i);
      end
    end
  end

  logic [2*LOOK-1:0] cand;
  logic [AGE_W-1:0] last_keep;
  logic keep_found;

  always_comb begin
    cand = '0;
    for (int k = 0; k < LOOK; k++) begin
      for (int j = 0; j < SLOTS; j++) begin
        cand[age(k, j)] = stage_r[k].slot[j].valid && stage_r[k].bid == trunc_bid &&
            stage_r[k].slot[j].kind != BK_PARITY && age(k, j) <= int'(trunc_limit);
      end
    end
    last_keep  = '0;
    keep_found = 1'b0;
    for (int i = 0; i < 2 * LOOK; i++) begin
      if (cand[i]) begin
        last_keep  = AGE_W'(i);
        keep_found = 1'b1;
      end
    end
    if (cw_found) begin
      last_keep  = cw_age;
      keep_found = 1'b1;
    end
  end

  // REWRITE
  pair_t rewritten[LOOK];
  logic [AGE_W-1:0] ebd_age;

  assign ebd_age = AGE_W'(AGE_HEAD) + AGE_W'(ebd_slot);

  always_comb begin
    int a;
    int d;
    a = 0;
    d = 0;
    for (int k = 0; k < LOOK; k++) begin
      rewritten[k] = stage_r[k];
      for (int j = 0; j < SLOTS; j++) begin
        a = age(k, j);
        if (ebd && stage_r[k].bid == head.bid) begin
          d = int'(ebd_age) - a;
          if (d <= 0) begin
            rewritten[k].slot[j] = '0;
          end else if (d <= CW_PAR) begin
            rewritten[k].slot[j].kind = BK_PARITY;
            rewritten[k].slot[j].burst_end = d == 1;
          end else if (d == CW_PAR + 1) begin
            rewritten[k].slot[j].kind = BK_LAST_DATA;
          end
        end
        if (trunc && stage_r[k].bid == trunc_bid) begin
          d = int'(last_keep) - a;
          if (!keep_found || d < 0) rewritten[k].slot[j] = '0;
          else if (d == 0) rewritten[k].slot[j].burst_end = 1'b1;
          if (cw_found && d >= 0 && d < CW_PAR) rewritten[k].slot[j].kind = BK_PARITY;
          if (cw_found && d == CW_PAR) rewritten[k].slot[j].kind = BK_LAST_DATA;
        end
      end
    end
    rewritten[0].live = !(ebd || (trunc && trunc_bid == head.bid));
  end

  assign kill = lock_r && !i_start && ((ebd && bid_r == head.bid) || (cut_head && bid_r == head.bid));

  // BURST END
  // o_busy holds the receiver reset off and must fall exactly 7 cycles after
  // the word that held the end delimiter's last bit, or the first word past a
  // cut burst's close. How early the end is found depends on its slot and the
  // bit offset, so it is held one or two cycles longer to make up the count.
  logic [1:0] hold;
  logic [1:0] hold_r;

  always_comb begin
    if (cut_head) hold = close_head ? 2'd1 : 2'd0;
    else if (ebd_slot) hold = (ashift_r > 8'(PMA_W)) ? 2'd2 : 2'd1;
    else hold = (ashift_r == 8'(BLK_W)) ? 2'd0 : 2'd1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_r <= '0;
    else if (kill) hold_r <= hold;
    else if (hold_r != '0) hold_r <= hold_r - 1'b1;
  end

  assign o_busy = lock_r || hold_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < STAGES; k++) stage_r[k] <= '0;
      apos_r[0] <= '0;
      apos_r[1] <= '0;
      ashift_r  <= '0;
    end else begin
      stage_r[0] <= entering;
      for (int k = 0; k < LOOK; k++) stage_r[k+1] <= rewritten[k];
      apos_r[0] <= pos0;
      apos_r[1] <= pos1;
      ashift_r  <= shift;
    end
  end

  // The tag moves only with pair 0 of its burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < STAGES; k++) tag_r[k] <= '0;
    end else begin
      if (i_start) tag_r[0] <= i_start_tag;
      for (int k = 0; k < LOOK; k++) begin
        if (stage_r[k].first) tag_r[k+1] <= tag_r[k];
      end
    end
  end

  assign o_slot = stage_r[STAGES-1].slot;
  assign o_tag  = tag_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic out_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_open_r <= 1'b0;
    else if (o_slot[1].valid && o_slot[1].burst_end) out_open_r <= 1'b0;
    else if (o_slot[0].valid && o_slot[0].burst_end) out_open_r <= 1'b0;
    else if (o_slot[0].valid && o_slot[0].burst_start) out_open_r <= 1'b1;
  end

  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot[1].valid |-> o_slot[0].valid)
  else $error("bat_us_sync_align: slot 1 valid without slot 0");

  a_one_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot[0].valid && o_slot[0].burst_start |-> !out_open_r)
  else $error("bat_us_sync_align: burst started before the previous one ended");

  a_blocks_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot[0].valid && !o_slot[0].burst_start |-> out_open_r)
  else $error("bat_us_sync_align: block outside a burst");

  a_nothing_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot[0].valid && o_slot[0].burst_end |-> !o_slot[1].valid)
  else $error("bat_us_sync_align: block after the burst end in one cycle");

  a_start_is_codeword_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot[0].valid && o_slot[0].burst_start |-> o_slot[0].cw_start && o_slot[0].kind != BK_PARITY)
  else $error("bat_us_sync_align: burst does not open a codeword");

  // A burst whose first block has left must keep a block to end on
  logic start_inside;

  always_comb begin
    start_inside = 1'b0;
    for (int k = 0; k < LOOK; k++) begin
      if (stage_r[k].first && stage_r[k].bid == trunc_bid) start_inside = 1'b1;
    end
  end

  a_truncation_keeps_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trunc && !start_inside |-> keep_found)
  else $error("bat_us_sync_align: truncated burst has no block to end on");

  a_no_kill_of_new_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !kill)
  else $error("bat_us_sync_align: new burst killed on entry");
`endif

endmodule
