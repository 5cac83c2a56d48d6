// Frame delineation and burst decision of the 1.25 Gb/s receiver.
module bat_us1g_pcs_frame
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input us1g_dec_t  [CG_PER_CYCLE-1:0] i_dec,
    input us1g_word_t                    i_word,

    output us1g_pcs_evt_t                    o_evt1g,
    output us1g_byte_t    [CG_PER_CYCLE-1:0] o_byte,
    output us1g_ctx_t                        o_ctx,
    output logic          [             1:0] o_code_err
);

  // Code-groups are kept while the four after them arrive, so that a start
  // is known as its code-group is delineated, and the next code-group's
  // start is known too. Words wait as long, 4 cycles behind the decoder.
  localparam int HIST = 8;
  localparam int WORDS = 5;
  localparam int DELIN = WORDS - 1;

  localparam logic [START_UI-1:0] PLAIN_START = start_pattern(1'b0);
  localparam logic [START_UI-1:0] FEC_START = start_pattern(1'b1);
  localparam logic [2*CG_W-1:0] TERM_EXTEND = term_pattern();
  localparam logic [2*CG_W-1:0] TERM_EXTEND_P = ~term_pattern();
  localparam logic signed [LIM_W-1:0] LIM_MIN = LIM_W'(-(2 ** (LIM_W - 1)) + UI_PER_WORD);

  typedef enum logic [1:0] {
    UNDECIDED = 2'd0,
    ACCEPTED  = 2'd1,
    DISCARDED = 2'd2
  } verdict_e;

  typedef enum logic [2:0] {
    OUTSIDE    = 3'd0,
    PLAIN      = 3'd1,
    FEC_DATA   = 3'd2,
    FEC_EXTEND = 3'd3,  // the /R/ after the end of the data
    FEC_PARITY = 3'd4
  } frame_e;

  typedef struct packed {
    logic                    burst;
    verdict_e                verdict;
    logic                    accepted;  // for the end report, also after a cut
    logic [1:0]              id;
    llid_t                   llid;
    logic                    disc;
    logic signed [LIM_W-1:0] lim;       // from bit 0 of the word delineated
    frame_e                  frame;
    logic                    keep;      // rest of a frame ended early
    logic                    bad;
    logic                    coll;
    logic                    sent;      // a byte of the open frame has left
    logic [COUNT1G_W-1:0]    count;     // bytes from preamble byte 1
    logic [7:0]              block;     // bytes of the current FEC block
    logic [3:0]              blocks;
    logic [7:0]              parity;    // parity bytes to come
    logic [4:0]              run;       // data code-groups in a row outside a frame
    logic                    orphan;
    logic                    seen;      // a start since signal detect rose
    logic                    pending;   // the accept waits for the first byte
    ltime1g_t                arrival;
    us1g_ctx_t               ctx;
  } state_t;

  function automatic logic near(input logic [START_UI-1:0] bits, input int tol);
    int count;
    count = 0;
    for (int i = 0; i < START_UI; i++) count += int'(bits[i]);
    return count <= tol;
  endfunction

  // HISTORY
  us1g_dec_t  [ HIST-1:0] hist_r;
  logic       [ HIST-1:0] plain_r;
  logic       [ HIST-1:0] fec_r;
  logic       [ HIST-1:0] term_r;
  us1g_word_t [WORDS-1:0] word_r;
  tq_t                    tq_down_r;  // word_r[DELIN].word_time.tq - 1
  tq_t                    tq_up_r;

  // START AND END PATTERNS
  // Found for the code-group four before each new one (starts) and the one
  // before it (/T/ /R/), once its followers are all in the same burst.
  logic       [ HIST-1:0] plain_now;
  logic       [ HIST-1:0] fec_now;
  logic       [ HIST-1:0] term_now;

  always_comb begin
    logic [START_UI-1:0] bits;
    logic [2*CG_W-1:0] pair;
    logic same;
    bits = '0;
    pair = '0;
    same = 1'b0;
    plain_now = plain_r;
    fec_now = fec_r;
    term_now = term_r;
    for (int j = 0; j < CG_PER_CYCLE; j++) begin
      if (2'(j) < word_r[0].count) begin
        same = 1'b1;
        for (int k = 1; k <= 4; k++) begin
          same = same && hist_r[j+k].valid && hist_r[j+k].burst == hist_r[j].burst;
        end
        bits = {hist_r[j].raw, hist_r[j+1].raw, hist_r[j+2].raw, hist_r[j+3].raw, hist_r[j+4].raw};
        if (same && hist_r[j+4].even) begin
          plain_now[j+4] = near(bits ^ PLAIN_START, START_TOL);
          fec_now[j+4]   = near(bits ^ FEC_START, START_TOL);
        end
        pair = {hist_r[j].raw, hist_r[j+1].raw};
        if (hist_r[j+1].valid && hist_r[j+1].burst == hist_r[j].burst) begin
          term_now[j+1] = near(START_UI'(pair ^ TERM_EXTEND), END_TOL) ||
              near(START_UI'(pair ^ TERM_EXTEND_P), END_TOL);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r    <= '0;
      plain_r   <= '0;
      fec_r     <= '0;
      term_r    <= '0;
      word_r    <= '0;
      tq_down_r <= '0;
      tq_up_r   <= '0;
    end else begin
      case (i_word.count)
        2'd2: begin
          hist_r  <= {hist_r[HIST-3:0], i_dec[0], i_dec[1]};
          plain_r <= {plain_now[HIST-3:0], 2'b00};
          fec_r   <= {fec_now[HIST-3:0], 2'b00};
          term_r  <= {term_now[HIST-3:0], 2'b00};
        end
        2'd1: begin
          hist_r  <= {hist_r[HIST-2:0], i_dec[0]};
          plain_r <= {plain_now[HIST-2:0], 1'b0};
          fec_r   <= {fec_now[HIST-2:0], 1'b0};
          term_r  <= {term_now[HIST-2:0], 1'b0};
        end
        default: begin
          plain_r <= plain_now;
          fec_r   <= fec_now;
          term_r  <= term_now;
        end
      endcase
      word_r    <= {word_r[WORDS-2:0], i_word};
      tq_down_r <= word_r[DELIN-1].word_time.tq - 1'b1;
      tq_up_r   <= word_r[DELIN-1].word_time.tq + 1'b1;
    end
  end

  // DELINEATION
  // The disparity at the start is the decoder's
  /* verilator lint_off UNUSEDSIGNAL */
  us1g_word_t word;
  /* verilator lint_on UNUSEDSIGNAL */
  int ahead;  // code-groups of the four words after it
  assign word = word_r[DELIN];

  always_comb begin
    ahead = 0;
    for (int k = 0; k < DELIN; k++) ahead += int'(word_r[k].count);
  end

  function automatic ltime1g_t arrive(input time_t t, input tq_t down, input tq_t up,
                                      input int off);
    int count_ui;
    ltime1g_t a;
    count_ui = int'(t.fifth) * UI_PER_FIFTH + off;
    a.tq = t.tq;
    if (count_ui < 0) begin
      a.tq = down;
      count_ui = count_ui + UI_PER_TQ;
    end else if (count_ui >= UI_PER_TQ) begin
      a.tq = up;
      count_ui = count_ui - UI_PER_TQ;
    end
    a.fifth = 3'(count_ui / UI_PER_FIFTH);
    a.ui = 2'(count_ui % UI_PER_FIFTH);
    return a;
  endfunction

  state_t state_r;
  state_t state;
  us1g_byte_t [CG_PER_CYCLE-1:0] slot;
  us1g_ctx_t ctx_out;
  logic frame_first;  // the first byte of a frame leaves
  logic orphan_out;
  us1g_pcs_evt_t evt;
  logic [1:0] code_err;

  always_comb begin
    // Each code-group is read for the fields its step needs
    /* verilator lint_off UNUSEDSIGNAL */
    us1g_dec_t x;
    us1g_dec_t y;
    int off_y;
    us1g_view_t view;
    /* verilator lint_on UNUSEDSIGNAL */
    logic y_valid;
    int pos;
    logic [2:0] at;
    logic [2:0] next_at;
    int off;
    logic x_start;
    logic x_fec;
    logic x_comma;
    logic x_past;
    logic y_start;
    logic y_past;
    logic [1:0] hit;
    logic sel;
    int latest;  // slot of the open frame's latest byte in this cycle
    int spare;  // slot for a byte that ends a frame or run with no code-group

    state = state_r;
    slot = '0;
    ctx_out = '0;
    frame_first = 1'b0;
    orphan_out = 1'b0;
    evt = '0;
    code_err = '0;
    latest = -1;
    spare = 0;
    x = '0;
    y = '0;
    y_valid = 1'b0;
    pos = 0;
    at = '0;
    next_at = '0;
    off = 0;
    off_y = 0;
    x_fec = 1'b0;
    x_start = 1'b0;
    x_comma = 1'b0;
    x_past = 1'b0;
    y_start = 1'b0;
    y_past = 1'b0;
    hit = '0;
    sel = 1'b0;
    view = '0;

    // Markers before the code-groups
    if (word.sd_rise) state.seen = 1'b0;
    if (word.start) begin
      state.burst = 1'b1;
      state.verdict = UNDECIDED;
      state.accepted = 1'b0;
      state.frame = OUTSIDE;
      state.keep = 1'b0;
      state.run = '0;
      state.orphan = 1'b0;
      state.pending = 1'b0;
    end

    for (int i = 0; i < CG_PER_CYCLE; i++) begin
      if (2'(i) < word.count) begin
        pos = ahead + int'(word.count) - 1 - i;
        at = 3'(pos);
        next_at = 3'(pos - 1);
        x = hist_r[at];
        off = int'(x.rel);
        if (i + 1 < int'(word.count)) begin
          y = hist_r[next_at];
          y_valid = 1'b1;
          off_y = int'(y.rel);
        end else if (pos >= 1) begin
          y = hist_r[next_at];
          y_valid = y.valid && y.burst == x.burst;
          off_y = int'(y.rel) + UI_PER_WORD;
        end else begin
          y_valid = 1'b0;
          off_y   = 0;
        end
        x_fec   = fec_now[at];
        x_start = x.even && (plain_now[at] || fec_now[at]);
        x_comma = x.comma && x.even;
        y_start = y_valid && y.even && (plain_now[next_at] || fec_now[next_at]);
        x_past  = LIM_W'(off) > state.lim;
        y_past  = LIM_W'(off_y) > state.lim;

        if (state.burst && state.verdict != DISCARDED) begin
          case (state.frame)
            OUTSIDE: begin
              if (x_start) begin
                state.seen = 1'b1;
                state.keep = 1'b0;
                state.run = '0;
                state.orphan = 1'b0;
                if (state.verdict == UNDECIDED) begin
                  for (int s = 0; s < 2; s++) begin
                    hit[s] = word.view[s].valid && off >= int'(word.view[s].lo)
                        && off <= int'(word.view[s].hi);
                  end
                  sel  = !hit[0];
                  view = word.view[sel];
                  if (hit == '0) begin
                    evt.unexpected = 1'b1;
                    state.verdict  = DISCARDED;
                  end else if (!view.disc && !view.active) begin
                    evt.dereg     = 1'b1;
                    evt.id        = view.id;
                    evt.llid      = view.llid;
                    state.verdict = DISCARDED;
                  end else if (view.cancelled || (!view.disc && view.accepted)) begin
                    evt.unexpected = 1'b1;
                    state.verdict  = DISCARDED;
                  end else begin
                    state.verdict  = ACCEPTED;
                    state.accepted = 1'b1;
                    state.id       = view.id;
                    state.llid     = view.llid;
                    state.disc     = view.disc;
                    state.lim      = view.lim;
                    state.pending  = 1'b1;
                    state.arrival  = arrive(word.word_time, tq_down_r, tq_up_r, off);
                  end
                end else if (x_past) begin
                  evt.cut = 1'b1;
                  evt.id = state.id;
                  evt.llid = state.llid;
                  state.verdict = DISCARDED;
                end
                if (state.verdict == ACCEPTED) begin
                  state.frame = x_fec ? FEC_DATA : PLAIN;
                  state.bad = 1'b0;
                  state.coll = 1'b0;
                  state.sent = 1'b0;
                  state.count = '0;
                  state.block = '0;
                  state.blocks = '0;
                  state.ctx = '{
                      llid: state.llid,
                      disc: state.disc,
                      start: arrive(word.word_time, tq_down_r, tq_up_r, off),
                      fec: x_fec
                  };
                end
              end else if (x_comma) begin
                state.keep = 1'b0;
                state.run = '0;
                state.orphan = 1'b0;
              end else if (!state.keep) begin
                if (x.kind == CG_DATA) begin
                  if (state.run != 5'(ORPHAN_RUN)) state.run = state.run + 1'b1;
                  if (state.run == 5'(ORPHAN_RUN)) state.orphan = 1'b1;
                end else begin
                  state.run = '0;
                end
              end

              // An orphan run leaves on its last code-group, before the next
              // start can put a first byte in the same cycle.
              if (state.frame == OUTSIDE && state.verdict != DISCARDED && state.orphan && y_valid
                  && (y_start || (y.comma && y.even))) begin
                slot[i] = '{valid: 1'b1, first: 1'b1, last: 1'b1, bad: 1'b1, default: '0};
                orphan_out = 1'b1;
                ctx_out = '{
                    llid: state.verdict == ACCEPTED ? state.llid : '0,
                    disc: state.verdict == ACCEPTED ? state.disc : 1'b1,
                    default: '0
                };
                state.orphan = 1'b0;
                state.run = '0;
              end
            end

            PLAIN: begin
              if (x_past || x_comma || x.kind == CG_TERM) begin
                if (x_past) begin
                  evt.cut = 1'b1;
                  evt.id = state.id;
                  evt.llid = state.llid;
                  state.verdict = DISCARDED;
                end else if (x_comma && state.disc && !state.coll) begin
                  evt.collision = 1'b1;
                  state.coll = 1'b1;
                end
                if (latest >= 0) begin
                  slot[latest].last = 1'b1;
                  slot[latest].bad  = 1'b1;
                end else begin
                  slot[i] = '{
                      valid: 1'b1,
                      first: !state.sent,
                      last: 1'b1,
                      bad: 1'b1,
                      default: '0
                  };
                  frame_first = frame_first || !state.sent;
                end
                state.frame = OUTSIDE;
                state.keep  = 1'b0;
              end else begin
                state.count = state.count + 1'b1;
                if (x.kind != CG_DATA) begin
                  state.bad = 1'b1;
                  if (state.disc && !state.coll) begin
                    evt.collision = 1'b1;
                    state.coll = 1'b1;
                  end
                end
                if (x.kind == CG_INVALID) code_err = code_err + 1'b1;
                slot[i] = '{valid: 1'b1, data: x.data, first: !state.sent, default: '0};
                frame_first = frame_first || !state.sent;
                state.sent = 1'b1;
                latest = i;
                if (state.count == COUNT1G_W'(FRAME_CAP)) begin
                  slot[i].last = 1'b1;
                  slot[i].bad  = 1'b1;
                  state.frame  = OUTSIDE;
                  state.keep   = 1'b1;
                end else if (y_valid && y.kind == CG_TERM && !y_past) begin
                  slot[i].last = 1'b1;
                  slot[i].bad  = state.bad || state.count < COUNT1G_W'(FRAME_BYTES_MIN);
                  state.frame  = OUTSIDE;
                end
              end
            end

            FEC_DATA, FEC_EXTEND, FEC_PARITY: begin
              if (x_past) begin
                evt.cut = 1'b1;
                evt.id = state.id;
                evt.llid = state.llid;
                state.verdict = DISCARDED;
                if (latest >= 0) begin
                  slot[latest].last = 1'b1;
                  slot[latest].bad  = 1'b1;
                end else begin
                  slot[i] = '{
                      valid: 1'b1,
                      first: !state.sent,
                      last: 1'b1,
                      bad: 1'b1,
                      default: '0
                  };
                  frame_first = frame_first || !state.sent;
                end
                state.frame = OUTSIDE;
              end else if (state.frame == FEC_EXTEND) begin
                state.frame = FEC_PARITY;
              end else if (state.frame == FEC_DATA && state.count != '0 && term_now[at]) begin
                state.frame  = FEC_EXTEND;
                state.parity = 8'(state.blocks + 4'(state.block != '0)) * 8'(FEC_PARITY_BYTES);
              end else begin
                if (x.kind == CG_ERRPROP) state.bad = 1'b1;
                if (x.kind == CG_INVALID) code_err = code_err + 1'b1;
                slot[i] = '{
                    valid: 1'b1,
                    data: x.data,
                    first: !state.sent,
                    parity: state.frame == FEC_PARITY,
                    default: '0
                };
                frame_first = frame_first || !state.sent;
                state.sent = 1'b1;
                latest = i;
                if (state.frame == FEC_PARITY) begin
                  state.parity = state.parity - 1'b1;
                  if (state.parity == '0) begin
                    slot[i].last = 1'b1;
                    slot[i].bad  = state.bad || state.count < COUNT1G_W'(FRAME_BYTES_MIN);
                    state.frame  = OUTSIDE;
                  end
                end else begin
                  state.count = state.count + 1'b1;
                  if (state.block == 8'(FEC_BLOCK - 1)) begin
                    state.block  = '0;
                    state.blocks = state.blocks + 1'b1;
                  end else begin
                    state.block = state.block + 1'b1;
                  end
                  if (state.count == COUNT1G_W'(FRAME_CAP)) begin
                    slot[i].last = 1'b1;
                    slot[i].bad  = 1'b1;
                    state.frame  = OUTSIDE;
                    state.keep   = 1'b1;
                  end else if (y_valid && term_now[next_at]) begin
                    slot[i].data_last = 1'b1;
                  end
                end
              end
            end

            default: ;
          endcase
        end
      end
    end

    // Markers after the code-groups
    spare = word.count == 2'd0 ? 0 : int'(word.count) - 1;
    if (word.finish && state.burst) begin
      if (state.verdict != DISCARDED && state.frame != OUTSIDE) begin
        if (word.lost && state.disc && !state.coll) evt.collision = 1'b1;
        if (latest >= 0) begin
          slot[latest].last = 1'b1;
          slot[latest].bad  = 1'b1;
        end else begin
          slot[spare] = '{valid: 1'b1, first: !state.sent, last: 1'b1, bad: 1'b1, default: '0};
          frame_first = frame_first || !state.sent;
        end
      end else if (state.verdict != DISCARDED && state.orphan) begin
        slot[spare] = '{valid: 1'b1, first: 1'b1, last: 1'b1, bad: 1'b1, default: '0};
        orphan_out = 1'b1;
        ctx_out = '{
            llid: state.verdict == ACCEPTED ? state.llid : '0,
            disc: state.verdict == ACCEPTED ? state.disc : 1'b1,
            default: '0
        };
      end
      state.burst = 1'b0;
      state.verdict = UNDECIDED;
      state.accepted = 1'b0;
      state.frame = OUTSIDE;
      state.keep = 1'b0;
      state.run = '0;
      state.orphan = 1'b0;
      state.pending = 1'b0;
    end
    if (word.sd_fall && word.sd_disc && !state.seen) evt.collision = 1'b1;

    // The accept leaves with the first byte of the burst
    if (frame_first) begin
      ctx_out = state.ctx;
      if (state.pending) begin
        evt.accept = 1'b1;
        evt.id = state.id;
        evt.llid = state.llid;
        evt.arrival = state.arrival;
        state.pending = 1'b0;
      end
    end

    // An accepted burst reports its end 7 cycles after its end cycle, one
    // cycle ahead of the delineation, so that the receiver reset hold can
    // end on time.
    if (word_r[DELIN-1].finish && !word_r[DELIN-1].start && state.accepted) begin
      evt.burst_end = 1'b1;
      evt.end_time  = word_r[DELIN-1].word_time;
    end

    // The limit moves 16 UI closer with every word
    if (state.lim > LIM_MIN) state.lim = state.lim - LIM_W'(UI_PER_WORD);
    else state.lim = LIM_MIN;
  end

  // OUTPUT
  // Bytes leave packed from slot 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= '0;
      o_byte     <= '0;
      o_ctx      <= '0;
      o_evt1g    <= '0;
      o_code_err <= '0;
    end else begin
      state_r    <= state;
      o_byte[0]  <= slot[0].valid ? slot[0] : slot[1];
      o_byte[1]  <= slot[0].valid ? slot[1] : '0;
      o_evt1g    <= evt;
      o_code_err <= code_err;
      if (frame_first || orphan_out) o_ctx <= ctx_out;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_history_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead + int'(word.count) <= HIST)
  else $error("bat_us1g_pcs_frame: code-group history too short");

  a_one_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(slot[0].first && slot[1].first))
  else $error("bat_us1g_pcs_frame: two frames begin in one cycle");

  a_one_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {evt.accept, evt.unexpected, evt.dereg}
  ))
  else $error("bat_us1g_pcs_frame: two decisions in one cycle");

  a_parity_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r.frame == FEC_PARITY |-> state_r.parity <= 8'(9 * FEC_PARITY_BYTES))
  else $error("bat_us1g_pcs_frame: more parity than nine blocks carry");
`endif

endmodule
