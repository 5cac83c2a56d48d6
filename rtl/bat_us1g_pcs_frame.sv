// Running disparity, lock strikes and frame delineation of the 1.25 Gb/s receiver.
module bat_us1g_pcs_frame
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input us1g_dec_t  [CG_PER_CYCLE-1:0] i_dec,
    input us1g_word_t                    i_word,

    output logic            o_lost,  // lock lost in this word, to the gearbox
    output us1g_pcs_out_t   o_out,   // bytes of the word 8 cycles back
    output us1g_pcs_early_t o_early  // reports of the word 7 cycles back
);

  // The history holds the code-groups of the word being delineated and of the
  // three words after it, which carry the four code-groups after any of its
  // code-groups. Group 0 is the newest.
  localparam int HIST = 8;
  localparam int WORDS = 4;
  localparam int DELIN = WORDS - 1;
  localparam int SHIFT_LOW = 6;  // TQ from a word to the output cycle, fifths 0 to 2
  localparam int FALL_SHIFT_LOW = 4;  // TQ from a fall word to its report, fifth 0
  localparam int UI_W = 8;

  typedef enum logic [2:0] {
    OUTSIDE    = 3'd0,
    START      = 3'd1,  // preamble bytes 1 to 4 to come
    PLAIN      = 3'd2,
    FEC_DATA   = 3'd3,
    FEC_EXTEND = 3'd4,  // the /R/ after the end of the data
    FEC_PARITY = 3'd5
  } frame_e;

  typedef struct packed {
    logic                 alive;
    logic                 rd;
    logic [2:0]           strikes;
    logic [1:0]           good;
    frame_e               frame;
    logic [1:0]           preamble;  // preamble bytes already sent
    logic                 fec;
    logic                 keep;      // rest of a frame ended early
    logic [4:0]           run;       // data code-groups in a row outside a frame
    logic                 orphan;
    logic                 seen;      // a start since signal detect rose
    logic                 bad;
    logic                 coll;
    logic [COUNT1G_W-1:0] count;     // data bytes from preamble byte 1
    logic [7:0]           block;     // bytes of the current FEC block
    logic [3:0]           blocks;
    logic [7:0]           parity;    // parity bytes to come
    ltime1g_t             start;
  } state_t;

  localparam logic [7:0] PREAMBLE[4] = '{8'h55, 8'hD5, 8'h55, 8'h55};

  function automatic off_t ceil_tq(input logic signed [UI_W-1:0] ui, input int shift);
    int tq;
    if (ui <= 0) tq = 0;
    else if (ui <= 20) tq = 1;
    else if (ui <= 40) tq = 2;
    else if (ui <= 60) tq = 3;
    else tq = 4;
    return OFF_W'(tq - shift);
  endfunction

  function automatic off_t floor_tq(input logic signed [UI_W-1:0] ui, input int shift);
    int tq;
    if (ui < 0) tq = -1;
    else if (ui < 20) tq = 0;
    else if (ui < 40) tq = 1;
    else if (ui < 60) tq = 2;
    else tq = 3;
    return OFF_W'(tq - shift);
  endfunction

  // Arrival of a UI at the pins from a word's TQ
  function automatic ltime1g_t arrive(input tq_t tq, input logic signed [UI_W-1:0] ui);
    ltime1g_t a;
    logic [4:0] rest;
    a.tq = tq;
    rest = 5'(ui);
    if (ui < 0) begin
      a.tq = tq - 1'b1;
      rest = 5'(ui + UI_W'(UI_PER_TQ));
    end else if (ui >= UI_W'(UI_PER_TQ)) begin
      a.tq = tq + 1'b1;
      rest = 5'(ui - UI_W'(UI_PER_TQ));
    end
    a.fifth = fifth_t'(rest[4:2]);
    a.ui = rest[1:0];
    return a;
  endfunction

  // HISTORY
  us1g_dec_t  [ HIST-1:0] hist_r;
  logic       [ HIST-1:0] plain_at;
  logic       [ HIST-1:0] fec_at;
  logic       [ HIST-1:0] term_at;
  logic       [ HIST-1:0] follows;
  us1g_word_t [WORDS-1:0] word_r;

  bat_us1g_pcs_hist #(
      .HIST(HIST)
  ) u_hist (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_dec    (i_dec),
      .i_count  (i_word.count),
      .o_hist   (hist_r),
      .o_plain  (plain_at),
      .o_fec    (fec_at),
      .o_term   (term_at),
      .o_follows(follows)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) word_r <= '0;
    else word_r <= {word_r[WORDS-2:0], i_word};
  end

  // DELINEATION
  // Each word and code-group is read for the fields its step needs
  /* verilator lint_off UNUSEDSIGNAL */
  us1g_word_t word;
  us1g_word_t word_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] ahead;  // code-groups of the three words after it

  assign word = word_r[DELIN];
  assign word_next = word_r[DELIN-1];
  assign ahead = 4'(word_r[0].count) + 4'(word_r[1].count) + 4'(word_r[2].count);

  state_t state_r;
  state_t state;
  us1g_pcs_out_t out;
  us1g_pcs_early_t early;
  logic lost;
  logic patch;  // an orphan run ended at the word's first code-group

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    us1g_dec_t x;
    us1g_dec_t y;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [2:0] at;
    logic x_start;
    logic x_fec;
    logic x_comma;
    logic ok;
    logic other;
    logic x_rd;
    logic y_term;
    logic y_next;
    cg_kind_e kind;
    logic [7:0] data;
    logic invalid;
    int latest;  // slot of the open frame's latest byte in this word
    int slot;
    int shift;
    logic signed [UI_W-1:0] ui;
    logic grew;

    state = state_r;
    out = '0;
    early = '0;
    lost = 1'b0;
    patch = 1'b0;
    latest = -1;
    slot = 0;
    x = '0;
    y = '0;
    at = '0;
    x_start = 1'b0;
    x_fec = 1'b0;
    x_comma = 1'b0;
    ok = 1'b0;
    other = 1'b0;
    x_rd = 1'b0;
    y_term = 1'b0;
    y_next = 1'b0;
    kind = CG_DATA;
    data = '0;
    invalid = 1'b0;
    ui = '0;
    grew = 1'b0;
    shift = SHIFT_LOW + int'(word.word_time.fifth >= 3'd3);

    // Markers before the code-groups
    if (word.sd_rise) state.seen = 1'b0;
    if (word.start) begin
      state.alive = 1'b1;
      state.rd = word.rd;
      state.strikes = '0;
      state.good = '0;
      state.frame = OUTSIDE;
      state.keep = 1'b0;
      state.run = '0;
      state.orphan = 1'b0;
      out.new_burst = 1'b1;
    end

    for (int i = 0; i < CG_PER_CYCLE; i++) begin
      if (2'(i) < word.count && state.alive && !lost) begin
        at = 3'(int'(ahead) + int'(word.count) - 1 - i);
        x = hist_r[at];
        y = at != '0 ? hist_r[at-1] : '0;
        y_next = at != '0 && follows[at];
        ui = UI_W'(word.word_time.fifth) * UI_W'(UI_PER_FIFTH) + UI_W'(x.rel);
        x_start = state.frame == OUTSIDE && (plain_at[at] || fec_at[at]);
        x_fec = fec_at[at];
        x_comma = x.comma && x.even;

        // Classing in the current column. A disparity error stands for its
        // table byte, other invalid and special code-groups for zero.
        ok = state.rd ? x.ok_p : x.ok_n;
        other = state.rd ? x.ok_n : x.ok_p;
        x_rd = state.rd ? x.rd_p : x.rd_n;
        if (!ok) begin
          kind = CG_INVALID;
          data = other && !x.special ? x.value : 8'h00;
        end else if (x.special) begin
          case (x.value)
            K28_5:   kind = x.even ? CG_COMMA : CG_INVALID;
            K27_7:   kind = CG_START;
            K28_2:   kind = CG_FSTART;
            K29_7:   kind = CG_TERM;
            K23_7:   kind = CG_EXTEND;
            default: kind = CG_ERRPROP;
          endcase
          data = 8'h00;
        end else begin
          kind = CG_DATA;
          data = x.value;
        end
        invalid = kind == CG_INVALID;

        // The start's five code-groups are not classed and count as valid
        if (x_start || state.frame == START) invalid = 1'b0;
        if (invalid) begin
          state.strikes = state.strikes + 1'b1;
          state.good = '0;
        end else if (state.strikes != '0) begin
          if (state.good == 2'(GOOD_RUN - 1)) begin
            state.strikes = state.strikes - 1'b1;
            state.good = '0;
          end else begin
            state.good = state.good + 1'b1;
          end
        end
        if (!x_start && state.frame != START) state.rd = x_rd;

        grew = 1'b0;
        if (x_start) begin
          if (state.orphan) begin
            if (i == 0) patch = 1'b1;
            else begin
              out.item[slot] = '{
                  valid: 1'b1,
                  kind: ITEM_ORPHAN,
                  first: 1'b1,
                  last: 1'b1,
                  bad: 1'b1,
                  default: '0
              };
              slot = slot + 1;
            end
          end
          state.frame = START;
          state.preamble = '0;
          state.fec = x_fec;
          state.start = arrive(word.word_time.tq, ui);
          state.seen = 1'b1;
          state.keep = 1'b0;
          state.run = '0;
          state.orphan = 1'b0;
          state.count = '0;
          state.block = '0;
          state.blocks = '0;
          state.bad = 1'b0;
          state.coll = 1'b0;
        end else begin
          case (state.frame)
            START: begin
              out.item[slot] = '{
                  valid: 1'b1,
                  kind: ITEM_BYTE,
                  data: PREAMBLE[state.preamble],
                  first: state.preamble == '0,
                  own: ceil_tq(ui, shift),
                  next: ceil_tq(ui + UI_W'(CG_W), shift),
                  default: '0
              };
              if (state.preamble == '0) begin
                out.start = state.start;
                out.start_lo = floor_tq(ui - UI_W'(CG_W), shift);
                out.start_hi = ceil_tq(ui - UI_W'(CG_W), shift);
                out.fec = state.fec;
              end
              grew = 1'b1;
              state.count = state.count + 1'b1;
              state.block = state.block + 1'b1;
              if (state.preamble == 2'd3) begin
                state.rd = state.fec;
                state.frame = state.fec ? FEC_DATA : PLAIN;
              end
              state.preamble = state.preamble + 1'b1;
            end

            OUTSIDE: begin
              if (x_comma) begin
                if (state.orphan) begin
                  if (i == 0) patch = 1'b1;
                  else begin
                    out.item[slot] = '{
                        valid: 1'b1,
                        kind: ITEM_ORPHAN,
                        first: 1'b1,
                        last: 1'b1,
                        bad: 1'b1,
                        default: '0
                    };
                    slot = slot + 1;
                  end
                end
                state.keep = 1'b0;
                state.run = '0;
                state.orphan = 1'b0;
              end else if (!state.keep) begin
                if (kind == CG_DATA) begin
                  if (state.run != 5'(ORPHAN_RUN)) state.run = state.run + 1'b1;
                  if (state.run == 5'(ORPHAN_RUN)) state.orphan = 1'b1;
                end else begin
                  state.run = '0;
                end
              end
            end

            PLAIN: begin
              if (x_comma) begin
                // A K28.5 at an even position ends the frame early
                if (latest >= 0) begin
                  out.item[latest].last = 1'b1;
                  out.item[latest].bad = 1'b1;
                  out.item[latest].coll_end = !state.coll;
                end else begin
                  out.item[slot] = '{
                      valid: 1'b1,
                      kind: ITEM_CARRIER,
                      last: 1'b1,
                      bad: 1'b1,
                      coll_end: !state.coll,
                      default: '0
                  };
                  slot = slot + 1;
                end
                state.coll  = 1'b1;
                state.frame = OUTSIDE;
                state.keep  = 1'b1;
                state.run   = '0;
              end else if (kind == CG_TERM) begin
                state.frame = OUTSIDE;
              end else begin
                out.item[slot] = '{
                    valid: 1'b1,
                    kind: ITEM_BYTE,
                    data: data,
                    invalid: invalid,
                    coll_self: kind != CG_DATA && !state.coll,
                    own: ceil_tq(ui, shift),
                    next: ceil_tq(ui + UI_W'(CG_W), shift),
                    default: '0
                };
                grew = 1'b1;
                if (kind != CG_DATA) begin
                  state.bad  = 1'b1;
                  state.coll = 1'b1;
                end
                state.count = state.count + 1'b1;
              end
            end

            FEC_DATA: begin
              if (term_at[at]) begin
                state.frame  = FEC_EXTEND;
                state.parity = 8'(state.blocks + 4'(state.block != '0)) * 8'(FEC_PARITY_BYTES);
              end else begin
                out.item[slot] = '{
                    valid: 1'b1,
                    kind: ITEM_BYTE,
                    data: data,
                    invalid: invalid,
                    own: ceil_tq(ui, shift),
                    next: ceil_tq(ui + UI_W'(CG_W), shift),
                    default: '0
                };
                grew = 1'b1;
                if (kind == CG_ERRPROP) state.bad = 1'b1;
                state.count = state.count + 1'b1;
                if (state.block == 8'(FEC_BLOCK - 1)) begin
                  state.block  = '0;
                  state.blocks = state.blocks + 1'b1;
                end else begin
                  state.block = state.block + 1'b1;
                end
              end
            end

            FEC_EXTEND: state.frame = FEC_PARITY;

            FEC_PARITY: begin
              out.item[slot] = '{
                  valid: 1'b1,
                  kind: ITEM_BYTE,
                  data: data,
                  parity: 1'b1,
                  invalid: invalid,
                  own: ceil_tq(ui, shift),
                  next: ceil_tq(ui + UI_W'(CG_W), shift),
                  default: '0
              };
              grew = 1'b1;
              if (kind == CG_ERRPROP) state.bad = 1'b1;
              state.parity = state.parity - 1'b1;
              if (state.parity == '0) begin
                out.item[slot].last = 1'b1;
                out.item[slot].bad = state.bad || state.count < COUNT1G_W'(FRAME_BYTES_MIN);
                out.item[slot].next = out.item[slot].own;
                state.frame = OUTSIDE;
              end
            end

            default: ;
          endcase
        end

        // The byte that the next code-group ends
        if (grew) begin
          latest = slot;
          if (state.count == COUNT1G_W'(FRAME_CAP) && state.frame != FEC_PARITY
              && state.frame != OUTSIDE) begin
            out.item[slot].last = 1'b1;
            out.item[slot].bad = 1'b1;
            out.item[slot].next = out.item[slot].own;
            state.frame = OUTSIDE;
            state.keep = 1'b1;
          end else if (state.frame == PLAIN) begin
            y_term = y_next && y.special && y.value == K29_7 && (state.rd ? y.ok_p : y.ok_n);
            if (y_term) begin
              out.item[slot].last = 1'b1;
              out.item[slot].data_last = 1'b1;
              out.item[slot].bad = state.bad || state.count < COUNT1G_W'(FRAME_BYTES_MIN);
            end
          end else if (state.frame == FEC_DATA) begin
            if (y_next && term_at[at-1]) begin
              out.item[slot].data_last = 1'b1;
              out.item[slot].next = ceil_tq(ui + UI_W'(3 * CG_W), shift);
            end
          end
          slot = slot + 1;
        end

        // The fourth strike ends the burst at this code-group
        if (state.strikes == 3'(STRIKES_LOST)) begin
          lost = 1'b1;
          if (state.frame != OUTSIDE) begin
            if (latest >= 0) begin
              out.item[latest].last = 1'b1;
              out.item[latest].bad  = 1'b1;
              if (!state.coll) begin
                out.item[latest].coll_self = grew;
                out.item[latest].coll_end  = !grew;
              end
            end else begin
              out.item[slot] = '{
                  valid: 1'b1,
                  kind: ITEM_CARRIER,
                  last: 1'b1,
                  bad: 1'b1,
                  coll_end: !state.coll,
                  default: '0
              };
              slot = slot + 1;
            end
          end else if (state.orphan) begin
            out.item[slot] = '{
                valid: 1'b1,
                kind: ITEM_ORPHAN,
                first: 1'b1,
                last: 1'b1,
                bad: 1'b1,
                default: '0
            };
            slot = slot + 1;
          end
        end
      end
    end

    // Markers after the code-groups
    if (state.alive && (lost || word.finish)) begin
      if (!lost && state.frame != OUTSIDE) begin
        out.item[slot] = '{valid: 1'b1, kind: ITEM_CARRIER, last: 1'b1, bad: 1'b1, default: '0};
      end else if (!lost && state.orphan) begin
        out.item[slot] = '{
            valid: 1'b1,
            kind: ITEM_ORPHAN,
            first: 1'b1,
            last: 1'b1,
            bad: 1'b1,
            default: '0
        };
      end
      state.alive = 1'b0;
      state.frame = OUTSIDE;
      state.keep = 1'b0;
      state.run = '0;
      state.orphan = 1'b0;
      state.strikes = '0;
      state.good = '0;
      early.burst_end = !word.start;
      early.end_time = word.word_time;
    end

    // Signal detect that falls in the next word, decided on this word's starts
    if (word_next.sd_fall) begin
      early.sd_fall = !state.seen;
      early.fall_lo = floor_tq(
        UI_W'(word_next.word_time.fifth) * UI_W'(UI_PER_FIFTH),
        FALL_SHIFT_LOW + int'(word_next.word_time.fifth >= 3'd1)
      );
      early.fall_hi = ceil_tq(
        UI_W'(word_next.word_time.fifth) * UI_W'(UI_PER_FIFTH),
        FALL_SHIFT_LOW + int'(word_next.word_time.fifth >= 3'd1)
      );
    end
  end

  // OUTPUT
  // Lost lock goes to the gearbox in the cycle it is found, to shorten the
  // words that went out at the old alignment.
  assign o_lost = lost;

  // The bytes wait one more cycle, so that an orphan run found to end at the
  // next word's first code-group can still leave with its last code-group.
  us1g_pcs_out_t out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
      out_r   <= '0;
      o_out   <= '0;
      o_early <= '0;
    end else begin
      state_r <= state;
      out_r   <= out;
      o_out   <= out_r;
      if (patch) begin
        o_out.item[0] <= '{
            valid: 1'b1,
            kind: ITEM_ORPHAN,
            first: 1'b1,
            last: 1'b1,
            bad: 1'b1,
            default: '0
        };
      end
      o_early <= early;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_history_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead + 4'(word.count) <= 4'(HIST))
  else $error("bat_us1g_pcs_frame: code-group history too short");

  a_patch_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) patch |-> !out_r.item[0].valid)
  else $error("bat_us1g_pcs_frame: an orphan byte meets other bytes");

  a_one_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(out.item[0].first && out.item[1].first))
  else $error("bat_us1g_pcs_frame: two frames begin in one cycle");

  a_parity_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r.frame == FEC_PARITY |-> state_r.parity <= 8'(9 * FEC_PARITY_BYTES))
  else $error("bat_us1g_pcs_frame: more parity than nine blocks carry");
`endif

endmodule
