// Burst decisions and the window limit at the output of the 1.25 Gb/s receiver.
module bat_us1g_pcs_win
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input time_t i_now,    // whole TQ only
    /* verilator lint_on UNUSEDSIGNAL */

    input us1g_arm_t   [1:0] i_arm1g,
    input us1g_pcs_out_t         i_out,
    input us1g_early_t       i_early,

    output us1g_pcs_evt_t                    o_evt1g,
    output us1g_byte_t    [CG_PER_CYCLE-1:0] o_byte,
    output us1g_ctx_t                        o_ctx,
    output logic          [             1:0] o_code_err
);

  localparam int SLOT_IDS = 4;

  typedef enum logic [1:0] {
    IDLE      = 2'd0,
    UNDECIDED = 2'd1,
    ACCEPTED  = 2'd2,
    DISCARDED = 2'd3
  } verdict_e;

  // Whole TQ from now, clamped to the few that the items span
  function automatic off_t from_now(input tq_t target, input tq_t now);
    logic signed [31:0] d;
    d = tq_diff(target, now);
    if (d > 32'sd15) return OFF_W'(15);
    if (d < -32'sd16) return OFF_W'(-16);
    return OFF_W'(d);
  endfunction

  // WINDOWS SEEN FROM NOW
  off_t [1:0] lo;
  off_t [1:0] hi;
  off_t [1:0] close;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      lo[s]    = from_now(i_arm1g[s].acc_lo, i_now.tq);
      hi[s]    = from_now(i_arm1g[s].acc_hi, i_now.tq);
      close[s] = from_now(i_arm1g[s].close, i_now.tq);
    end
  end

  // BURST STATE
  verdict_e verdict_r;
  logic accepted_r;  // for the end report, also after a cut
  logic [1:0] id_r;
  llid_t llid_r;
  logic disc_r;
  tq_t limit_r;
  logic [SLOT_IDS-1:0] taken_r;  // a unicast slot of this id has accepted a burst

  verdict_e verdict;
  logic accepted;
  logic [1:0] id;
  llid_t llid;
  logic disc;
  tq_t limit;
  logic [SLOT_IDS-1:0] taken;
  us1g_pcs_evt_t evt;
  us1g_byte_t [CG_PER_CYCLE-1:0] slot;
  us1g_ctx_t ctx;
  logic [1:0] code_err;

  always_comb begin
    logic [1:0] match;
    logic sel;
    off_t limit_now;
    logic pass;
    logic cut;
    us1g_item_t item;

    verdict = i_out.new_burst ? UNDECIDED : verdict_r;
    accepted = i_out.new_burst ? 1'b0 : accepted_r;
    id = id_r;
    llid = llid_r;
    disc = disc_r;
    limit = limit_r;
    taken = taken_r;
    evt = '0;
    slot = '0;
    ctx = '0;
    code_err = '0;
    match = '0;
    sel = 1'b0;
    pass = 1'b0;
    cut = 1'b0;
    item = '0;

    // Reports of the words one cycle behind the bytes
    if (i_early.burst_end && accepted) begin
      evt.burst_end = 1'b1;
      evt.end_time  = i_early.end_time;
    end
    if (i_early.sd_fall) begin
      for (int s = 0; s < 2; s++) begin
        if (i_arm1g[s].valid && i_arm1g[s].disc && i_early.fall_lo >= lo[s]
            && i_early.fall_hi <= close[s]) begin
          evt.collision = 1'b1;
        end
      end
    end

    // The first start of a burst is decided with its preamble byte 1
    if (verdict == UNDECIDED && i_out.item[0].valid && i_out.item[0].first
        && i_out.item[0].kind == ITEM_BYTE) begin
      for (int s = 0; s < 2; s++) begin
        match[s] = i_arm1g[s].valid && i_out.start_lo >= lo[s] && i_out.start_hi <= hi[s]
            && i_out.start_hi <= close[s];
      end
      sel = !match[0];
      if (match == '0) begin
        evt.unexpected = 1'b1;
        verdict = DISCARDED;
      end else if (!i_arm1g[sel].disc && !i_arm1g[sel].active) begin
        evt.dereg = 1'b1;
        evt.id = i_arm1g[sel].id;
        evt.llid = i_arm1g[sel].llid;
        verdict = DISCARDED;
      end else if (i_arm1g[sel].cancelled || (!i_arm1g[sel].disc && taken_r[i_arm1g[sel].id])) begin
        evt.unexpected = 1'b1;
        verdict = DISCARDED;
      end else begin
        evt.accept = 1'b1;
        evt.id = i_arm1g[sel].id;
        evt.llid = i_arm1g[sel].llid;
        evt.arrival = i_out.start;
        verdict = ACCEPTED;
        accepted = 1'b1;
        id = i_arm1g[sel].id;
        llid = i_arm1g[sel].llid;
        disc = i_arm1g[sel].disc;
        limit = i_arm1g[sel].close;
        if (!i_arm1g[sel].disc) taken[i_arm1g[sel].id] = 1'b1;
      end
    end
    limit_now = evt.accept ? close[sel] : from_now(limit_r, i_now.tq);

    // Bytes within the limit of an accepted burst
    for (int i = 0; i < CG_PER_CYCLE; i++) begin
      item = i_out.item[i];
      pass = 1'b0;
      cut  = 1'b0;
      if (item.valid && verdict != DISCARDED) begin
        if (item.kind == ITEM_ORPHAN) begin
          pass = 1'b1;
          ctx.llid = verdict == ACCEPTED ? llid : '0;
          ctx.disc = verdict == ACCEPTED ? disc : 1'b1;
        end else if (verdict == ACCEPTED) begin
          if (item.first && i_out.start_hi > limit_now) begin
            verdict = DISCARDED;
            cut = 1'b1;
          end else if (item.kind == ITEM_BYTE && item.own > limit_now) begin
            // A start within the limit whose preamble byte 1 is not
            item = '{
                valid: 1'b1,
                kind: ITEM_CARRIER,
                first: 1'b1,
                last: 1'b1,
                bad: 1'b1,
                default: '0
            };
            pass = 1'b1;
            cut = 1'b1;
          end else begin
            pass = 1'b1;
            cut  = item.kind == ITEM_BYTE && item.next > limit_now;
            if (cut) begin
              item.last = 1'b1;
              item.bad  = 1'b1;
            end
            if (item.invalid) code_err = code_err + 1'b1;
            if (disc && (item.coll_self || (item.coll_end && !cut))) evt.collision = 1'b1;
          end
          if (pass && item.first) begin
            ctx.llid  = llid;
            ctx.disc  = disc;
            ctx.start = i_out.start;
            ctx.fec   = i_out.fec;
          end
          if (cut) begin
            evt.cut  = 1'b1;
            evt.id   = id;
            evt.llid = llid;
            verdict  = DISCARDED;
          end
        end
      end
      if (pass) begin
        slot[i] = '{
            valid: 1'b1,
            data: item.data,
            first: item.first,
            data_last: item.data_last,
            parity: item.parity,
            last: item.last,
            bad: item.bad
        };
      end
    end

    // A slot id's flag lasts while a valid slot carries it
    for (int n = 0; n < SLOT_IDS; n++) begin
      if (!((i_arm1g[0].valid && i_arm1g[0].id == 2'(n)) || (i_arm1g[1].valid && i_arm1g[1].id == 2'(n))))
        taken[n] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_r  <= IDLE;
      accepted_r <= 1'b0;
      id_r       <= '0;
      llid_r     <= '0;
      disc_r     <= 1'b0;
      limit_r    <= '0;
      taken_r    <= '0;
    end else begin
      verdict_r  <= verdict;
      accepted_r <= accepted;
      id_r       <= id;
      llid_r     <= llid;
      disc_r     <= disc;
      limit_r    <= limit;
      taken_r    <= taken;
    end
  end

  // OUTPUT
  // Slot 1 never passes without slot 0, so the slots stay packed. Nothing
  // leaves in a cycle of i_rst_n, also in its first, before the flops clear.
  assign o_evt1g = i_rst_n ? evt : '0;
  assign o_byte = i_rst_n ? slot : '0;
  assign o_ctx = i_rst_n ? ctx : '0;
  assign o_code_err = i_rst_n ? code_err : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slots_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot[1].valid |-> slot[0].valid)
  else $error("bat_us1g_pcs_win: second byte slot used alone");

  a_one_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {evt.accept, evt.unexpected, evt.dereg}
  ))
  else $error("bat_us1g_pcs_win: two decisions in one cycle");

  a_spans_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_arm1g[0].valid && i_arm1g[1].valid
      && i_out.item[0].first && i_out.start_lo >= lo[0] && i_out.start_hi <= hi[0]
      && i_out.start_lo >= lo[1] && i_out.start_hi <= hi[1]))
  else $error("bat_us1g_pcs_win: a start in the spans of both slots");

  a_end_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt.burst_end |-> !evt.accept)
  else $error("bat_us1g_pcs_win: a burst ends in the cycle of its accept");
`endif

endmodule
