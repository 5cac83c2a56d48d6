module tb_us_fec;
  import bat_pkg::*;

  localparam int LATENCY = 56;  // cycles, as specified
  localparam int LATENCY_MAX = 80;
  localparam int RESET_CYCLES = 5;
  localparam int DRAIN_CYCLES = 300;

  typedef enum int {
    CW_OK   = 0,
    CW_CORR = 1,
    CW_FAIL = 2
  } cw_event_e;

  typedef struct {
    int               cw;
    int               in_cycle;
    logic [BLK_W-1:0] sent;
    logic [BLK_W-1:0] received;
    logic [BLK_W-1:0] data;
    bit               bad;
    bit               start;
    bit               stop;
    int               segment;
    burst_tag_t       tag;
  } exp_block_t;

  typedef struct {
    int        cw;
    cw_event_e kind;
    int        symbols;
    bit        heavy;
    int        segment;
  } exp_event_t;

  // Outcome of one codeword as seen at the output
  typedef struct {
    int blocks;
    bit all_sent_clean;  // every block as sent, none marked
    bit all_received_bad;  // every block as received, all marked
    bit altered_clean;  // some block altered and not marked
  } cw_seen_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  us_slot_t [SLOTS-1:0] slot_in;
  burst_tag_t tag_in;
  fec_slot_t [SLOTS-1:0] slot_out;
  burst_tag_t tag_out;
  logic [4:0] sym_corr;
  evt_vec_t evt;

  bat_us_fec u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_slot    (slot_in),
      .i_tag     (tag_in),
      .o_slot    (slot_out),
      .o_tag     (tag_out),
      .o_sym_corr(sym_corr),
      .o_evt     (evt)
  );

  always #5 clk = ~clk;

  // TEST STATE
  string data_dir;
  string mode;
  int stim_cycles;
  int stim_fd;
  exp_block_t exp_blocks[$];
  exp_event_t exp_events[$];
  cw_seen_t seen[int];
  bit heavy_cw[int];
  int cycle;
  int segment;
  int latency;
  bit quiet;
  bit stim_done;
  int errors;
  int blocks_checked;
  int events_seen[3];
  int symbols_expected;
  int symbols_seen;
  int events_dropped;
  int blocks_dropped;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, text);
  endfunction

  // EXPECTATIONS
  // Fields are scanned into locals first, because Verilator cannot scan into struct members.
  function automatic burst_tag_t make_tag(logic [7:0] llid, int disc, logic [31:0] tq, int fifth, int lbit,
                                          logic [SCR_W-1:0] seed);
    burst_tag_t tag;
    tag.llid = llid;
    tag.disc = disc[0];
    tag.bd_time.tq = tq;
    tag.bd_time.fifth = fifth_t'(fifth);
    tag.bd_time.lbit = linebit_t'(lbit);
    tag.seed = seed;
    return tag;
  endfunction

  function automatic void load_expected();
    int fd;
    string line;
    burst_tag_t tag;
    exp_block_t b;
    exp_event_t e;
    int cw;
    int in_cycle;
    logic [BLK_W-1:0] sent;
    logic [BLK_W-1:0] received;
    logic [BLK_W-1:0] data;
    int kind;
    int symbols;
    int heavy;
    int bad;
    int start;
    int stop;
    int segment_id;
    logic [7:0] llid;
    int disc;
    logic [31:0] tq;
    int fifth;
    int lbit;
    logic [SCR_W-1:0] seed;

    fd = $fopen({data_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expect.txt", data_dir);
    while ($fgets(line, fd) > 0) begin
      case (line.getc(0))
        "M": void'($sscanf(line, "M %s %d", mode, stim_cycles));
        "T": begin
          void'($sscanf(line, "T %h %d %h %d %d %h", llid, disc, tq, fifth, lbit, seed));
          tag = make_tag(llid, disc, tq, fifth, lbit, seed);
        end
        "B": begin
          void'($sscanf(line, "B %d %d %h %h %h %d %d %d %d", cw, in_cycle, sent, received, data, bad, start,
                        stop, segment_id));
          b.cw = cw;
          b.in_cycle = in_cycle;
          b.sent = sent;
          b.received = received;
          b.data = data;
          b.segment = segment_id;
          b.bad = bad[0];
          b.start = start[0];
          b.stop = stop[0];
          b.tag = tag;
          exp_blocks.push_back(b);
        end
        "E": begin
          void'($sscanf(line, "E %d %d %d %d %d", cw, kind, symbols, heavy, segment_id));
          e.cw = cw;
          e.symbols = symbols;
          e.segment = segment_id;
          e.kind = cw_event_e'(kind);
          e.heavy = heavy[0];
          exp_events.push_back(e);
          if (e.kind == CW_CORR) symbols_expected += e.symbols;
        end
        default: ;
      endcase
    end
    $fclose(fd);
    $display("tb_us_fec: %s, %0d data blocks and %0d codewords expected", mode, exp_blocks.size(),
             exp_events.size());
  endfunction

  // STIMULUS
  function automatic burst_tag_t random_tag();
    return burst_tag_t'({$urandom, $urandom, $urandom, $urandom});
  endfunction

  task automatic drive_row();
    string line;
    int valid[SLOTS];
    int kind[SLOTS];
    int flags[SLOTS];
    logic [BLK_W-1:0] blk[SLOTS];
    int tag_valid;
    logic [7:0] llid;
    int disc;
    logic [31:0] tq;
    int fifth;
    int lbit;
    logic [SCR_W-1:0] seed;

    if (stim_done || $fgets(line, stim_fd) <= 0 || line.getc(0) == "Q") begin
      stim_done = 1'b1;
      rst_n   <= 1'b1;
      slot_in <= '0;
      return;
    end

    if (line.getc(0) == "R") begin
      rst_n   <= 1'b0;
      slot_in <= '0;
      tag_in  <= random_tag();
      return;
    end

    void'($sscanf(line, "C %d %h %d %d %d %h %d %d %d %h %d %h %d %d %h", valid[0], blk[0], kind[0], flags[0],
                  valid[1], blk[1], kind[1], flags[1], tag_valid, llid, disc, tq, fifth, lbit, seed));
    rst_n <= 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      slot_in[s].valid       <= valid[s][0];
      slot_in[s].blk         <= blk[s];
      slot_in[s].kind        <= blk_kind_e'(kind[s]);
      slot_in[s].cw_start    <= flags[s][2];
      slot_in[s].burst_start <= flags[s][1];
      slot_in[s].burst_end   <= flags[s][0];
    end
    tag_in <= make_tag(llid, disc, tq, fifth, lbit, seed);
  endtask

  // OUTPUT CHECKS
  function automatic void note_block(exp_block_t e, fec_slot_t s);
    cw_seen_t c;
    if (!seen.exists(e.cw)) begin
      c.blocks = 0;
      c.all_sent_clean = 1'b1;
      c.all_received_bad = 1'b1;
      c.altered_clean = 1'b0;
      seen[e.cw] = c;
    end
    c = seen[e.cw];
    c.blocks++;
    c.all_sent_clean &= (s.blk == e.sent) && !s.bad;
    c.all_received_bad &= (s.blk == e.received) && s.bad;
    c.altered_clean |= (s.blk != e.sent) && !s.bad;
    seen[e.cw] = c;
  endfunction

  function automatic void check_slot(int s);
    exp_block_t e;
    int delay;

    if ($isunknown(slot_out[s].valid)) begin
      fail($sformatf("o_slot[%0d].valid is unknown", s));
      return;
    end
    if (!slot_out[s].valid) return;
    if (exp_blocks.size() == 0) begin
      fail($sformatf("o_slot[%0d] holds a block that was never sent: %h", s, slot_out[s].blk));
      return;
    end

    e = exp_blocks.pop_front();
    blocks_checked++;
    delay = cycle - e.in_cycle;
    if (latency < 0) begin
      latency = delay;
      if (latency >= LATENCY_MAX) fail($sformatf("latency %0d is not under %0d cycles", latency, LATENCY_MAX));
      if (latency != LATENCY) fail($sformatf("latency %0d, the specification states %0d", latency, LATENCY));
    end else if (delay != latency) begin
      fail($sformatf("codeword %0d block left %0d cycles after it entered, the latency is %0d", e.cw, delay,
                     latency));
    end

    if (slot_out[s].blk !== e.data)
      fail($sformatf("codeword %0d: block %h, expected %h (sent %h, received %h)", e.cw, slot_out[s].blk, e.data,
                     e.sent, e.received));
    if (slot_out[s].bad !== e.bad)
      fail($sformatf("codeword %0d: bad is %b, expected %b", e.cw, slot_out[s].bad, e.bad));
    if (slot_out[s].burst_start !== e.start)
      fail($sformatf("codeword %0d: burst_start is %b, expected %b", e.cw, slot_out[s].burst_start, e.start));
    if (slot_out[s].burst_end !== e.stop)
      fail($sformatf("codeword %0d: burst_end is %b, expected %b", e.cw, slot_out[s].burst_end, e.stop));
    if (e.start && tag_out !== e.tag) fail($sformatf("codeword %0d: tag %h, expected %h", e.cw, tag_out, e.tag));
    note_block(e, slot_out[s]);
  endfunction

  function automatic void check_events();
    exp_event_t e;
    int fired;
    cw_event_e kind;

    if ($isunknown(evt) || $isunknown(sym_corr)) begin
      fail("o_evt or o_sym_corr is unknown");
      return;
    end
    for (int n = 0; n < EV_N; n++) begin
      if (evt[n] && !(n inside {EV_FEC_CW_OK, EV_FEC_CW_CORR, EV_FEC_CW_FAIL}))
        fail($sformatf("event %0d does not belong to the decoder", n));
    end
    fired = int'(evt[EV_FEC_CW_OK]) + int'(evt[EV_FEC_CW_CORR]) + int'(evt[EV_FEC_CW_FAIL]);
    if (fired == 0) begin
      if (sym_corr != 0) fail($sformatf("o_sym_corr is %0d with no codeword event", sym_corr));
      return;
    end
    if (fired > 1) begin
      fail("two codeword events in one cycle");
      return;
    end
    kind = evt[EV_FEC_CW_OK] ? CW_OK : evt[EV_FEC_CW_CORR] ? CW_CORR : CW_FAIL;
    events_seen[kind]++;
    if (kind == CW_CORR) symbols_seen += int'(sym_corr);
    if (exp_events.size() == 0) begin
      fail($sformatf("codeword event %s with no codeword left", kind.name()));
      return;
    end
    e = exp_events.pop_front();
    if (kind != e.kind) fail($sformatf("codeword %0d: event %s, expected %s", e.cw, kind.name(), e.kind.name()));
    else if (kind == CW_CORR && int'(sym_corr) != e.symbols)
      fail($sformatf("codeword %0d: o_sym_corr %0d, expected %0d", e.cw, sym_corr, e.symbols));
    else if (kind != CW_CORR && sym_corr != 0)
      fail($sformatf("codeword %0d: o_sym_corr %0d with %s", e.cw, sym_corr, kind.name()));
  endfunction

  // Blocks must leave exactly on time, so a late one is reported in the cycle it was due
  function automatic void check_due();
    int due;
    if (exp_blocks.size() == 0) return;
    due = exp_blocks[0].in_cycle + (latency < 0 ? LATENCY_MAX : latency);
    if (due > cycle) return;
    fail($sformatf("codeword %0d block that entered in cycle %0d did not leave by cycle %0d", exp_blocks[0].cw,
                   exp_blocks[0].in_cycle, due));
    void'(exp_blocks.pop_front());
  endfunction

  // What entered before a reset and had not left is lost
  function automatic void drop_segment();
    while (exp_blocks.size() > 0 && exp_blocks[0].segment == segment) begin
      void'(exp_blocks.pop_front());
      blocks_dropped++;
    end
    while (exp_events.size() > 0 && exp_events[0].segment == segment) begin
      if (exp_events[0].kind == CW_CORR) symbols_expected -= exp_events[0].symbols;
      void'(exp_events.pop_front());
      events_dropped++;
    end
    segment++;
  endfunction

  function automatic void check_quiet();
    for (int s = 0; s < SLOTS; s++) if (slot_out[s].valid !== 1'b0) fail($sformatf("o_slot[%0d] valid in reset", s));
    if (evt !== '0) fail("o_evt not zero in reset");
  endfunction

  // CLOCK
  // A reset row takes effect at the end of its cycle, so the outputs go quiet from the next one.
  always @(posedge clk) begin
    if (cycle > stim_cycles + DRAIN_CYCLES + 10) $fatal(1, "watchdog: the run did not end after %0d cycles", cycle);
    if (cycle >= 0) begin
      if (quiet) check_quiet();
      else begin
        check_slot(0);
        check_slot(1);
        check_events();
        check_due();
      end
      if (!rst_n && !quiet) drop_segment();
      quiet = !rst_n;
    end
    cycle++;
    if (cycle >= 0) drive_row();
  end

  // REPORT
  function automatic void report();
    int corrected;
    int failed;
    int miscorrected;

    $display("RESULT: decode latency %0d cycles", latency);
    $display("RESULT: codewords ok %0d corrected %0d failed %0d, symbols corrected %0d", events_seen[CW_OK],
             events_seen[CW_CORR], events_seen[CW_FAIL], symbols_seen);
    if (mode == "miscorrect") begin
      foreach (seen[cw]) begin
        if (!heavy_cw.exists(cw)) continue;
        if (seen[cw].altered_clean) miscorrected++;
        else if (seen[cw].all_sent_clean) corrected++;
        else if (seen[cw].all_received_bad) failed++;
      end
      $display("RESULT: codewords with 17 to 24 errors %0d: corrected %0d failed %0d miscorrected %0d",
               heavy_cw.num(), corrected, failed, miscorrected);
      if (miscorrected != 0) fail($sformatf("%0d codewords left altered and unmarked", miscorrected));
    end
    if (blocks_dropped > 0 || events_dropped > 0)
      $display("tb_us_fec: %0d blocks and %0d codeword events lost to resets", blocks_dropped, events_dropped);
    if (symbols_seen != symbols_expected)
      fail($sformatf("o_sym_corr adds up to %0d, expected %0d", symbols_seen, symbols_expected));
  endfunction

  initial begin
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "+data_dir= is required");
    load_expected();
    foreach (exp_events[i]) if (exp_events[i].heavy) heavy_cw[exp_events[i].cw] = 1'b1;
    stim_fd = $fopen({data_dir, "/stim.txt"}, "r");
    if (stim_fd == 0) $fatal(1, "cannot open %s/stim.txt", data_dir);

    latency = -1;
    cycle = -RESET_CYCLES - 1;
    slot_in = '0;
    tag_in = '0;

    wait (stim_done);
    repeat (DRAIN_CYCLES) @(posedge clk);

    if (exp_blocks.size() > 0)
      fail($sformatf("%0d data blocks never left, first of codeword %0d", exp_blocks.size(), exp_blocks[0].cw));
    if (exp_events.size() > 0)
      fail($sformatf("%0d codeword events never came, first for codeword %0d", exp_events.size(),
                     exp_events[0].cw));
    report();
    $display("tb_us_fec: %0d data blocks checked, %0d errors", blocks_checked, errors);
    if (errors > 0) $error("tb_us_fec: FAILED");
    $finish;
  end

endmodule
