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
  localparam logic [1:0] PAR_HEADER[CW_PAR] = '{SH_PAR0, SH_PAR1, SH_PAR1, SH_PAR0};
  localparam int HDR_TOL = 1;  // parity header bit errors before an end delimiter
  localparam int BARE_TOL = 2;  // end delimiter bit errors without parity headers
  localparam int START_TOL = 3;  // end delimiter bit errors at a codeword start after parity headers

  typedef struct packed {
    logic                  live;    // pair of a burst that has not ended
    logic                  first;   // pair 0 of its burst
    logic                  drain;   // burst open after its last codeword
    logic                  disc;    // burst in a discovery window
    logic [1:0]            bid;
    logic [1:0]            wid;
    blk_kind_e [SLOTS-1:0] pkind;   // kind by codeword position
    logic [SLOTS-1:0]      cw_end;  // fourth parity block by position
    us_slot_t [SLOTS-1:0]  slot;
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
  logic [3:0] bare_tol;
  logic [3:0] start_tol;

  assign tol = (i_tol > 4'(BD_TOL_MAX)) ? 4'(BD_TOL_MAX) : i_tol;
  assign bare_tol = (tol > 4'(BARE_TOL)) ? 4'(BARE_TOL) : tol;
  assign start_tol = (tol > 4'(START_TOL)) ? 4'(START_TOL) : tol;

  // LOCK STAGE
  logic [PMA_W-1:0] hist1_r;
  logic [PMA_W-1:0] hist2_r;
  logic lock_r;
  logic drain_r;
  logic [7:0] shift_r;
  logic [1:0] bid_r;
  logic [1:0] wid_r;
  logic disc_r;
  logic [POS_W-1:0] pos_r;

  logic lock;
  logic drain;
  logic [7:0] shift;
  logic [1:0] bid;
  logic [1:0] wid;
  logic disc;
  logic [POS_W-1:0] pos0;
  logic [POS_W-1:0] pos1;
  logic [3*PMA_W-1:0] window;
  logic [PMA_W-1:0] aligned;
  logic kill;
  logic drain_start;

  assign lock = i_start || lock_r;
  assign drain = !i_start && (drain_r || drain_start);
  assign shift = i_start ? i_start_shift : shift_r;
  assign bid = i_start ? bid_r + 1'b1 : bid_r;
  assign wid = i_start ? i_start_wid : wid_r;
  assign disc = i_start ? i_start_tag.disc : disc_r;
  assign pos0 = i_start ? '0 : pos_r;
  assign pos1 = pos_step(pos0);
  assign window = {i_word, hist1_r, hist2_r};
  assign aligned = PMA_W'(window >> shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist1_r <= '0;
      hist2_r <= '0;
      lock_r  <= 1'b0;
      drain_r <= 1'b0;
      shift_r <= '0;
      bid_r   <= '0;
      wid_r   <= '0;
      disc_r  <= 1'b0;
      pos_r   <= '0;
    end else begin
      hist1_r <= i_word;
      hist2_r <= hist1_r;
      lock_r  <= lock && !kill;
      drain_r <= lock && !kill && drain;
      shift_r <= shift;
      bid_r   <= bid;
      wid_r   <= wid;
      disc_r  <= disc;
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
    entering.live = lock && !kill;
    entering.first = i_start;
    entering.drain = drain;
    entering.bid = bid;
    entering.wid = wid;
    entering.disc = disc;
    for (int j = 0; j < SLOTS; j++) begin
      entering.pkind[j] = count_kind(j == 0 ? pos0 : pos1);
      entering.cw_end[j] = (j == 0 ? pos0 : pos1) == POS_LAST;
      entering.slot[j].valid = lock && !kill && !drain;
      entering.slot[j].blk = aligned[j*BLK_W+:BLK_W];
      entering.slot[j].kind = count_kind(j == 0 ? pos0 : pos1);
      entering.slot[j].cw_start = (j == 0 ? pos0 : pos1) == '0;
      entering.slot[j].burst_start = i_start && j == 0;
      entering.slot[j].burst_end = 1'b0;
    end
  end

  // Ages count blocks in stages 0 to 4, oldest first
  function automatic int age(input int stage, input int slot);
    return 2 * (LOOK - 1 - stage) + slot;
  endfunction

  localparam int AGE_HEAD = 2 * (LOOK - 1);
  localparam int AGE_W = 4;

  /* verilator lint_off UNUSEDSIGNAL */
  pair_t head;
  pair_t older;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head  = stage_r[0];
  assign older = stage_r[1];

  // LAST CODEWORD END
  // Each head block N that may follow a last codeword is tested as the end
  // delimiter and as the block after four parity headers. The five blocks
  // before N are still in stages 0 to 3.
  // A scrambled data block has the end delimiter's sync header, so the full
  // tolerance is given only after parity headers. Elsewhere a data block
  // within BD_TOL of the end delimiter would end the burst early. Position 0
  // follows true parity headers even when N is the next codeword's first
  // data block, so there the tolerance is capped at 3.
  logic [1:0] header[2*LOOK];
  logic [2*LOOK-1:0] own;
  logic [6:0] ebd_dist[SLOTS];
  logic [3:0] hdr_dist[SLOTS];
  logic [3:0] par_tol[SLOTS];  // threshold after parity headers
  logic [SLOTS-1:0] par_before;
  logic [SLOTS-1:0] ebd_at;
  logic [SLOTS-1:0] hdr_at;
  logic [SLOTS-1:0] end_at;
  logic end_any;
  logic end_slot;
  logic end_ebd;
  logic [AGE_W-1:0] p3_age;  // fourth parity block of the found codeword

  always_comb begin
    for (int k = 0; k < LOOK; k++) begin
      for (int j = 0; j < SLOTS; j++) begin
        own[age(k, j)] = stage_r[k].slot[j].valid && stage_r[k].bid == head.bid;
        header[age(k, j)] = stage_r[k].slot[j].blk[1:0];
      end
    end
    for (int j = 0; j < SLOTS; j++) begin
      ebd_dist[j] = popcount(head.slot[j].blk ^ BURST_END_DELIM);
      hdr_dist[j] = '0;
      par_before[j] = 1'b1;
      hdr_at[j] = head.slot[j].valid && apos_r[j] >= POS_EBD_MIN && header[AGE_HEAD+j] != SH_PAR1;
      for (int q = 0; q < CW_PAR; q++) begin
        hdr_dist[j] = hdr_dist[j] + 4'(header[AGE_HEAD+j-CW_PAR+q][0] != PAR_HEADER[q][0])
            + 4'(header[AGE_HEAD+j-CW_PAR+q][1] != PAR_HEADER[q][1]);
        par_before[j] = par_before[j] && own[AGE_HEAD+j-CW_PAR+q];
        hdr_at[j] = hdr_at[j] && own[AGE_HEAD+j-CW_PAR+q] && header[AGE_HEAD+j-CW_PAR+q] == PAR_HEADER[q];
      end
      par_before[j] = par_before[j] && hdr_dist[j] <= 4'(HDR_TOL);
      par_tol[j] = (apos_r[j] == '0) ? start_tol : tol;
      ebd_at[j] = head.slot[j].valid && (apos_r[j] >= POS_EBD_MIN || (apos_r[j] == '0 && !head.first))
          && (ebd_dist[j] <= 7'(bare_tol) || (par_before[j] && ebd_dist[j] <= 7'(par_tol[j])));
    end
  end

  assign end_at   = ebd_at | hdr_at;
  assign end_any  = end_at != '0;
  assign end_slot = !end_at[0];
  assign end_ebd  = ebd_at[end_slot];
  assign p3_age   = AGE_W'(AGE_HEAD - 1) + AGE_W'(end_slot);

  // WINDOW CLOSE
  // A close cuts the head's burst. Bits from the start of the head's first
  // block to the close give the oldest age that may still be kept.
  logic cut_pending_r;
  logic [1:0] cut_bid_r;
  logic [AGE_W-1:0] cut_limit_r;
  logic close_head;
  logic cut_head;
  logic cut_drained;
  logic signed [9:0] close_room;
  logic [AGE_W-1:0] close_limit;
  logic [AGE_W-1:0] cut_limit;
  logic end_take;
  logic end_at_n;
  logic disc_cut;

  assign close_head = i_close && head.slot[0].valid && head.wid == i_close_wid;
  assign cut_head = head.slot[0].valid && !head.first
      && (close_head || (cut_pending_r && head.bid == cut_bid_r));
  assign cut_drained = i_close && head.live && head.drain && head.wid == i_close_wid;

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

  assign cut_limit = close_head ? close_limit : cut_limit_r;

  // A codeword found at the close still ends the burst when its fourth
  // parity block is kept. A unicast burst found by its parity headers stays
  // open to its limit, but a discovery burst ends there as a cut, so that a
  // later delimiter in the window is not taken for a collision.
  assign end_take = end_any && (!cut_head || p3_age <= cut_limit);
  assign end_at_n = end_take && (end_ebd || head.disc) && !cut_head;
  assign disc_cut = end_at_n && !end_ebd;
  assign drain_start = end_take && !end_ebd && !head.disc && !cut_head;

  // LATE CLOSE
  // A close is known up to two cycles after an end was taken in front of it.
  // One before the last bit of N makes the end a cut, and one before the
  // fourth parity block also cuts the blocks back. Offsets count
  // bits from the start of the oldest word under the head when the end was
  // taken.
  localparam int OFFSET_W = 10;

  logic [1:0] late_cycles_r;  // 2 in the cycle after the end, then 1
  logic [1:0] late_bid_r;
  logic [1:0] late_wid_r;
  logic late_ebd_r;
  logic late_at_n_r;  // the burst ended at N
  logic [OFFSET_W-1:0] late_end_last_r;  // last bit of N
  logic [OFFSET_W-1:0] late_p3_first_r;  // fourth parity block's first bit
  logic [AGE_W-1:0] late_limit_r;  // latest age kept when the fourth goes
  logic late_close;
  logic [OFFSET_W-1:0] close_offset;
  logic late_cut;
  logic late_trunc;

  assign late_close = late_cycles_r != '0 && i_close && i_close_wid == late_wid_r;
  assign close_offset = ((late_cycles_r == 2'd2) ? OFFSET_W'(2 * PMA_W) : OFFSET_W'(3 * PMA_W))
      - OFFSET_W'(BITS_PER_FIFTH) * OFFSET_W'(i_close_over);
  assign late_cut = late_close && late_at_n_r && close_offset < late_end_last_r;
  assign late_trunc = late_close && close_offset < late_p3_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_cycles_r   <= '0;
      late_bid_r      <= '0;
      late_wid_r      <= '0;
      late_ebd_r      <= 1'b0;
      late_at_n_r     <= 1'b0;
      late_end_last_r <= '0;
      late_p3_first_r <= '0;
      late_limit_r    <= '0;
    end else if (end_take && !cut_head) begin
      late_cycles_r <= 2'd2;
      late_bid_r <= head.bid;
      late_wid_r <= head.wid;
      late_ebd_r <= end_ebd;
      late_at_n_r <= end_ebd || head.disc;
      late_end_last_r <= OFFSET_W'(ashift_r) + (end_slot ? OFFSET_W'(BLK_W) : '0) + OFFSET_W'(BLK_W - 1);
      late_p3_first_r <= OFFSET_W'(ashift_r) - (end_slot ? '0 : OFFSET_W'(BLK_W));
      late_limit_r <= p3_age - AGE_W'(SLOTS + 1);
    end else if (late_cycles_r != '0) begin
      late_cycles_r <= late_cycles_r - 1'b1;
    end
  end

  // TRUNCATION
  // An unfinished burst is truncated when the next one reaches stage 0, cut
  // when its window closes, or cut back by a late close. It then ends on its
  // latest block within the limit that is not the first, second or third
  // parity block by position. Ending there leaves the decoder an unfinished
  // codeword, or a whole one when that block is the fourth parity block.
  logic old_open;
  logic old_trunc;
  logic cut_trunc;
  logic trunc;
  logic [1:0] trunc_bid;
  logic [AGE_W-1:0] trunc_limit;

  assign old_open = head.first && older.live;
  assign old_trunc = old_open && !older.drain;
  assign cut_trunc = cut_head && !end_take;
  assign trunc = old_trunc || cut_trunc || late_trunc;

  always_comb begin
    if (old_trunc) begin
      trunc_bid   = older.bid;
      trunc_limit = AGE_W'(age(1, 1));
    end else if (late_trunc) begin
      trunc_bid   = late_bid_r;
      trunc_limit = late_limit_r;
    end else begin
      trunc_bid   = head.bid;
      trunc_limit = cut_limit;
    end
  end

  // A late close counts only an end delimiter, because a discovery burst's
  // header end was counted when it was taken
  logic cut_event;
  logic cut_pair;
  logic cut_held_r;

  assign cut_event = (old_open && older.wid != head.wid) || cut_head || cut_drained || disc_cut
      || (late_cut && late_ebd_r);

  // One close can cut a discovery burst and the late end delimiter of the
  // burst before it. The second cut goes out a cycle later, when no cut can
  // come.
  assign cut_pair = cut_head && late_cut && late_ebd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_pending_r   <= 1'b0;
      cut_bid_r       <= '0;
      cut_limit_r     <= '0;
      o_evt_cut       <= 1'b0;
      cut_held_r      <= 1'b0;
      o_evt_collision <= 1'b0;
    end else begin
      cut_pending_r   <= head.first && close_head;
      cut_bid_r       <= head.bid;
      cut_limit_r     <= close_limit - AGE_W'(SLOTS);
      o_evt_cut       <= cut_event || cut_held_r;
      cut_held_r      <= cut_pair;
      o_evt_collision <= old_open && older.wid == head.wid;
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
            (stage_r[k].pkind[j] != BK_PARITY || stage_r[k].cw_end[j]) &&
            age(k, j) <= int'(trunc_limit);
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
  end

  // REWRITE
  // A found codeword is rewritten from N back, a truncation from its last kept
  // block, which takes back its positional kind after a late close.
  pair_t rewritten[LOOK];
  logic [AGE_W-1:0] end_age;

  assign end_age = AGE_W'(AGE_HEAD) + AGE_W'(end_slot);

  always_comb begin
    int a;
    int d;
    a = 0;
    d = 0;
    for (int k = 0; k < LOOK; k++) begin
      rewritten[k] = stage_r[k];
      for (int j = 0; j < SLOTS; j++) begin
        a = age(k, j);
        if (end_take && stage_r[k].bid == head.bid) begin
          d = int'(end_age) - a;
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
          if (!keep_found || d < 0) begin
            rewritten[k].slot[j] = '0;
          end else begin
            rewritten[k].slot[j].kind = stage_r[k].pkind[j];
            rewritten[k].slot[j].burst_end = d == 0;
          end
        end
      end
    end
    rewritten[0].live  = head.live && !(end_at_n || cut_head || cut_drained);
    rewritten[0].drain = head.drain || drain_start;
  end

  assign kill = lock_r && !i_start && bid_r == head.bid && (end_at_n || cut_head || cut_drained);

  // BURST END
  // o_busy holds the receiver reset off and must fall exactly 7 cycles after
  // the word that held the last bit of N, or the first word past a cut
  // burst's close. How early the end is found depends on its slot and the
  // bit offset, so it is held one or two cycles longer to make up the count.
  logic [1:0] hold;
  logic [1:0] hold_r;
  logic [1:0] hold_nxt;

  always_comb begin
    if (cut_drained) hold = 2'd1;
    else if (cut_head) hold = close_head ? 2'd1 : 2'd0;
    else if (end_slot) hold = (ashift_r > 8'(PMA_W)) ? 2'd2 : 2'd1;
    else hold = (ashift_r == 8'(BLK_W)) ? 2'd0 : 2'd1;
  end

  // A late cut ends the hold one cycle after the close, like any cut
  always_comb begin
    if (kill) hold_nxt = hold;
    else if (hold_r != '0) hold_nxt = hold_r - 1'b1;
    else hold_nxt = '0;
    if (late_cut && hold_nxt == '0) hold_nxt = 2'd1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_r <= '0;
    else hold_r <= hold_nxt;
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

  a_one_truncation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {old_trunc, cut_trunc, late_trunc}
  ))
  else $error("bat_us_sync_align: two truncations in one cycle");

  a_one_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {old_open && older.wid != head.wid, cut_head, cut_drained, disc_cut, late_cut && late_ebd_r}
  ) || (cut_pair && !old_open && !cut_drained && !disc_cut))
  else $error("bat_us_sync_align: two cuts in one cycle other than a close of two bursts");

  a_cut_pair_discovery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_pair |-> head.disc)
  else $error("bat_us_sync_align: two bursts cut by one close in a unicast window");

  a_held_cut_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_held_r |-> !cut_event)
  else $error("bat_us_sync_align: a cut meets the one held back");

  a_late_trunc_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_trunc |-> late_cycles_r == 2'd2)
  else $error("bat_us_sync_align: fourth parity block cut back after it left the look-ahead");

  a_drain_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_r |-> lock_r)
  else $error("bat_us_sync_align: drained burst without a lock");

  a_no_kill_of_new_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !kill)
  else $error("bat_us_sync_align: new burst killed on entry");
`endif

endmodule
