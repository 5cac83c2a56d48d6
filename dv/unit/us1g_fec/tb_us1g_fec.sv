module tb_us1g_fec;
  import bat_pkg::*;
  import bat_us1g_pkg::*;

  localparam int RESET_CYCLES = 5;
  localparam int DRAIN_CYCLES = 1600;
  localparam int K = 239;

  // Figures of the specification
  localparam int DELAY_MAX = 1100 - 8 - 4;  // outcome bound less the PCS and the MAC
  localparam int DROP_DELAY = 1;  // the drop is reported in the cycle after the last byte
  localparam int STAGE_CYCLES = 48;
  localparam int QUEUE_DELAY = 3;  // from the 16th parity byte to the codeword queue
  localparam int VERDICT_SLACK = 4;
  localparam int BUFFER_BYTES = 4096;
  localparam int FRAME_ENTRIES = 32;
  localparam int CODEWORD_ENTRIES = 8;
  localparam int STORE_ENTRIES = 16;

  // Byte flags of the stimulus file
  localparam int F_FIRST = 1;
  localparam int F_DATA_LAST = 2;
  localparam int F_PARITY = 4;
  localparam int F_LAST = 8;
  localparam int F_BAD = 16;

  typedef enum int {
    CW_NONE = 0,
    CW_CORR = 1,
    CW_FAIL = 2
  } verdict_e;

  class exp_frame;
    int ident;
    int last_cycle;
    bit bad;
    us1g_ctx_t ctx;
    int segment;
    logic [7:0] data[$];
  endclass

  class exp_drop;
    int ident;
    int cycle;
    logic [7:0] llid;
    bit disc;
    int segment;
  endclass

  class exp_codeword;
    int ident;
    int index;
    verdict_e kind;
    int symbols;
    int complete;
    int read_end;
    int segment;
    int errors;
    bit loose;  // on a line that breaks the gap, where stage 2 may wait for the store
    bit dropped;  // of a frame that is rolled back, so never read
    int stage2;  // latest start of stage 2
    int verdict;  // latest verdict, or the verdict seen
  endclass

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  us1g_byte_t [1:0] byte_in;
  us1g_ctx_t ctx_in;
  us1g_fec_byte_t [1:0] byte_out;
  us1g_ctx_t ctx_out;
  us1g_drop_t code_drop;
  logic [3:0] sym1g;
  us1g_fec_evt_t evt;

  bat_us1g_fec u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_byte     (byte_in),
      .i_ctx      (ctx_in),
      .o_byte     (byte_out),
      .o_ctx      (ctx_out),
      .o_code_drop(code_drop),
      .o_sym1g    (sym1g),
      .o_evt      (evt)
  );

  always #5 clk = ~clk;

  // ORDER CHECK
  // The order property of the formal proof, here on every frame ordinal
  // modulo 64, more than the frames the unit holds, each checker watching
  // one byte offset drawn at the start
  localparam int WATCHERS = 64;
  logic [WATCHERS-1:0][10:0] watch_byte;

  for (genvar w = 0; w < WATCHERS; w++) begin : g_order
    bat_fv_us1g_fec_chk #(
        .INDEX_W (6),
        .OFFSET_W(11)
    ) u_order (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_byte      (byte_in),
        .i_ctx       (ctx_in),
        .o_byte      (byte_out),
        .o_ctx       (ctx_out),
        .o_evt       (evt),
        .i_watch     (6'(w)),
        .i_watch_byte(watch_byte[w]),
        .i_plain_only(1'b0)
    );
  end

  // TEST STATE
  string data_dir;
  string mode;
  int stim_cycles;
  int stim_fd;
  string stim_line;
  bit stim_pending;
  bit stim_done;
  int reset_left;
  int cycle;
  int segment;
  bit quiet;
  int errors;

  exp_frame frames[$];
  exp_drop drops[$];
  exp_codeword codewords[$];  // every codeword, for the bounds
  exp_codeword verdicts[$];  // codewords with errors, in verdict order
  exp_codeword unread[$];  // decided and not yet read
  int total_frames;
  int total_drops;
  int total_corrected;
  int total_symbols;
  int total_failed;
  int total_codewords;
  int total_heavy;

  exp_frame current;
  int out_index;
  int frames_checked;
  int drops_checked;
  int delay_max;
  int drop_delay_max;
  int seen_corrected;
  int seen_symbols;
  int seen_failed;
  int seen_buffer_drops;
  int heavy_corrected;
  int heavy_failed;
  int lost_to_reset;

  // Occupancy as seen from the ports
  int buffer_level;
  int buffer_high;
  int frame_level;
  int frame_high;
  int input_bytes;
  int inflight_high;
  int store_high;
  int verdict_late_max;
  exp_codeword previous;  // last codeword to complete
  int next_codeword;  // first codeword not yet complete
  int inflight;
  int read_ident;  // frame being read, and the next byte of it
  int read_index;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, text);
  endfunction

  // EXPECTATIONS
  function automatic logic [7:0] hex_byte(string text, int index);
    string pair = text.substr(2 * index, 2 * index + 1);
    return 8'(pair.atohex());
  endfunction

  function automatic us1g_ctx_t make_ctx(logic [7:0] llid, int disc, logic [36:0] start, int fec);
    us1g_ctx_t ctx;
    ctx.llid = llid;
    ctx.disc = disc[0];
    ctx.start = start;
    ctx.fec = fec[0];
    return ctx;
  endfunction

  // Fields are scanned into locals first, because Verilator cannot scan into class members
  function automatic void load_expected();
    int fd;
    string line;
    string hex;
    int ident;
    int last_cycle;
    int bad;
    logic [7:0] llid;
    int disc;
    logic [36:0] start;
    int fec;
    int seg;
    int count;
    int index;
    int kind;
    int symbols;
    int complete;
    int read_end;
    int errors_in;
    int loose;
    int dropped;
    exp_frame f;
    exp_drop d;
    exp_codeword c;

    fd = $fopen({data_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expect.txt", data_dir);
    while ($fgets(line, fd) > 0) begin
      case (line.getc(0))
        "M": void'($sscanf(line, "M %s %d", mode, stim_cycles));
        "F": begin
          void'($sscanf(line, "F %d %d %d %h %d %h %d %d %d %s", ident, last_cycle, bad, llid, disc, start, fec, seg,
                        count, hex));
          f = new();
          f.ident = ident;
          f.last_cycle = last_cycle;
          f.bad = bad[0];
          f.ctx = make_ctx(llid, disc, start, fec);
          f.segment = seg;
          if (hex.len() != 2 * count) $fatal(1, "frame %0d: %0d hex digits for %0d bytes", ident, hex.len(), count);
          for (int n = 0; n < count; n++) f.data.push_back(hex_byte(hex, n));
          frames.push_back(f);
        end
        "D": begin
          void'($sscanf(line, "D %d %d %h %d %d", ident, last_cycle, llid, disc, seg));
          d = new();
          d.ident = ident;
          d.cycle = last_cycle;
          d.llid = llid;
          d.disc = disc[0];
          d.segment = seg;
          drops.push_back(d);
        end
        "E": begin
          loose = 0;
          dropped = 0;
          void'($sscanf(line, "E %d %d %d %d %d %d %d %d %d %d", ident, index, kind, symbols, complete, read_end, seg,
                        errors_in, loose, dropped));
          c = new();
          c.ident = ident;
          c.index = index;
          c.kind = verdict_e'(kind);
          c.symbols = symbols;
          c.complete = complete;
          c.read_end = read_end;
          c.segment = seg;
          c.errors = errors_in;
          c.loose = loose[0];
          c.dropped = dropped[0];
          codewords.push_back(c);
          if (c.kind != CW_NONE) verdicts.push_back(c);
        end
        "Z":
        void'($sscanf(line, "Z %d %d %d %d %d %d %d", total_frames, total_drops, total_corrected, total_symbols,
                      total_failed, total_codewords, total_heavy));
        default: ;
      endcase
    end
    $fclose(fd);
    if (mode == "") $fatal(1, "%s/expect.txt has no mode line", data_dir);
    $display("tb_us1g_fec: %s, %0d frames, %0d drops and %0d codewords expected over %0d cycles", mode,
             frames.size(), drops.size(), codewords.size(), stim_cycles);
  endfunction

  // STIMULUS
  function automatic us1g_byte_t junk_byte();
    us1g_byte_t b;
    b = us1g_byte_t'($urandom);
    b.valid = 1'b0;
    return b;
  endfunction

  function automatic us1g_byte_t make_byte(logic [7:0] value, int flags);
    us1g_byte_t b;
    b = junk_byte();
    b.valid = 1'b1;
    b.data = value;
    b.first = (flags & F_FIRST) != 0;
    b.data_last = (flags & F_DATA_LAST) != 0;
    b.parity = (flags & F_PARITY) != 0;
    b.last = (flags & F_LAST) != 0;
    b.bad = (flags & F_BAD) != 0;
    return b;
  endfunction

  function automatic void count_input(us1g_byte_t b);
    if (!b.valid) return;
    if (!b.parity) begin
      input_bytes++;
      buffer_level++;
    end
    if (b.last) begin
      if (b.bad) buffer_level -= input_bytes;
      else begin
        buffer_level += input_bytes % 2;
        frame_level++;
      end
      input_bytes = 0;
    end
  endfunction

  // Drives the inputs of one cycle. Slots without a byte and the context between starts carry junk.
  task automatic drive_cycle();
    int at;
    int count;
    int value[2];
    int flags[2];
    logic [7:0] llid;
    int disc;
    logic [36:0] start;
    int fec;
    us1g_byte_t b[2];

    b[0] = junk_byte();
    b[1] = junk_byte();
    ctx_in <= us1g_ctx_t'({$urandom, $urandom});

    if (reset_left > 0) begin
      reset_left--;
      rst_n <= 1'b0;
      b[0].valid = 1'($urandom_range(1));
      b[1].valid = 1'($urandom_range(1));
      byte_in[0] <= b[0];
      byte_in[1] <= b[1];
      return;
    end
    rst_n <= 1'b1;

    if (!stim_pending && !stim_done) begin
      if ($fgets(stim_line, stim_fd) > 0) stim_pending = 1'b1;
      else stim_done = 1'b1;
    end
    if (stim_pending) begin
      void'($sscanf(stim_line.substr(2, stim_line.len() - 1), "%d", at));
      if (stim_line.getc(0) == "R" && at == cycle) begin
        void'($sscanf(stim_line, "R %d %d", at, count));
        stim_pending = 1'b0;
        reset_left = count - 1;
        rst_n <= 1'b0;
        b[0].valid = 1'($urandom_range(1));
        b[1].valid = 1'($urandom_range(1));
        input_bytes = 0;
      end else if (stim_line.getc(0) == "C" && at == cycle) begin
        void'($sscanf(stim_line, "C %d %d %h %d %h %d %h %d %h %d", at, count, value[0], flags[0], value[1], flags[1],
                      llid, disc, start, fec));
        stim_pending = 1'b0;
        for (int s = 0; s < count; s++) begin
          b[s] = make_byte(8'(value[s]), flags[s]);
          count_input(b[s]);
          if (b[s].first) ctx_in <= make_ctx(llid, disc, start, fec);
        end
      end else if (at < cycle) $fatal(1, "stimulus line for cycle %0d read in cycle %0d", at, cycle);
    end
    byte_in[0] <= b[0];
    byte_in[1] <= b[1];
  endtask

  // OUTPUT CHECKS
  function automatic void check_byte(us1g_fec_byte_t b);
    int delay;

    if (current == null) begin
      if (!b.first) begin
        fail($sformatf("byte %h leaves outside a frame", b.data));
        return;
      end
      if (frames.size() == 0) begin
        fail("a frame leaves that was never sent or should have been dropped");
        current = new();
        current.ident = -1;
        out_index = 0;
        return;
      end
      current = frames.pop_front();
      out_index = 0;
      if (ctx_out !== current.ctx)
        fail($sformatf("frame %0d: context %h, expected %h", current.ident, ctx_out, current.ctx));
    end else if (b.first) begin
      fail($sformatf("frame %0d: first on byte %0d", current.ident, out_index));
    end
    if (current.ident < 0) begin
      if (b.last) current = null;
      return;
    end

    if (out_index < current.data.size() && b.data !== current.data[out_index])
      fail($sformatf("frame %0d: byte %0d (block %0d, offset %0d) is %h, expected %h", current.ident, out_index,
                     out_index / K, out_index % K, b.data, current.data[out_index]));
    buffer_level--;
    read_ident = current.ident;
    read_index = out_index + 1;
    while (unread.size() > 0 && unread[0].ident == current.ident && unread[0].read_end == out_index)
      void'(unread.pop_front());

    if (b.last != (out_index == current.data.size() - 1))
      fail($sformatf("frame %0d: last is %b on byte %0d of %0d", current.ident, b.last, out_index,
                     current.data.size()));
    out_index++;
    if (!b.last && out_index < current.data.size()) return;

    if (b.bad !== current.bad)
      fail($sformatf("frame %0d: bad is %b, expected %b", current.ident, b.bad, current.bad));
    delay = cycle - current.last_cycle;
    if (delay > delay_max) delay_max = delay;
    if (delay > DELAY_MAX)
      fail($sformatf("frame %0d ended %0d cycles after its last byte arrived, over %0d", current.ident, delay,
                     DELAY_MAX));
    buffer_level -= current.data.size() % 2;
    frame_level--;
    frames_checked++;
    current = null;
  endfunction

  function automatic void check_drop();
    exp_drop d;
    int delay;
    if ($isunknown(code_drop.valid)) begin
      fail("o_code_drop.valid is unknown");
      return;
    end
    if (!code_drop.valid) return;
    if (drops.size() == 0) begin
      fail($sformatf("coding drop of link %h with none expected", code_drop.llid));
      return;
    end
    d = drops.pop_front();
    delay = cycle - d.cycle;
    if (delay > drop_delay_max) drop_delay_max = delay;
    if (delay != DROP_DELAY)
      fail($sformatf("frame %0d: coding drop %0d cycles after its last byte", d.ident, delay));
    if (code_drop.llid !== d.llid || code_drop.disc !== d.disc)
      fail($sformatf("frame %0d: coding drop of link %h disc %b, expected %h %b", d.ident, code_drop.llid,
                     code_drop.disc, d.llid, d.disc));
    drops_checked++;
  endfunction

  function automatic void check_events();
    exp_codeword c;
    verdict_e kind;
    if ($isunknown(evt) || $isunknown(sym1g)) begin
      fail("o_evt or o_sym1g is unknown");
      return;
    end
    if (evt[EV_US1G_BUF_DROP]) begin
      seen_buffer_drops++;
      fail("frame buffer drop at the line rate");
    end
    if (evt[EV_FEC1G_CW_CORR] && evt[EV_FEC1G_CW_FAIL]) begin
      fail("corrected and failed in one cycle");
      return;
    end
    if (!evt[EV_FEC1G_CW_CORR] && !evt[EV_FEC1G_CW_FAIL]) begin
      if (sym1g != 0) fail($sformatf("o_sym1g is %0d with no corrected codeword", sym1g));
      return;
    end
    kind = evt[EV_FEC1G_CW_CORR] ? CW_CORR : CW_FAIL;
    if (kind == CW_CORR) begin
      seen_corrected++;
      seen_symbols += int'(sym1g);
    end else seen_failed++;
    if (verdicts.size() == 0) begin
      fail($sformatf("verdict %s with no codeword left", kind.name()));
      return;
    end
    c = verdicts.pop_front();
    if (kind != c.kind)
      fail($sformatf("frame %0d block %0d (%0d errors): %s, galois gives %s", c.ident, c.index, c.errors,
                     kind.name(), c.kind.name()));
    else if (kind == CW_CORR && int'(sym1g) != c.symbols)
      fail($sformatf("frame %0d block %0d: o_sym1g %0d, expected %0d", c.ident, c.index, sym1g, c.symbols));
    if (c.errors > 8) begin
      if (kind == CW_CORR) heavy_corrected++;
      else heavy_failed++;
    end
    // a block read out in the cycle of its verdict or before it holds no entry
    if (!c.dropped && (c.ident > read_ident || (c.ident == read_ident && c.read_end >= read_index)))
      unread.push_back(c);
    if (unread.size() > store_high) store_high = unread.size();
    if (unread.size() > STORE_ENTRIES)
      fail($sformatf("%0d codewords decided and not read, the store holds %0d", unread.size(), STORE_ENTRIES));
    check_stage_bound(c);
    inflight--;
    if (inflight < 0) fail($sformatf("frame %0d block %0d decided before its last parity byte", c.ident, c.index));
  endfunction

  // Upper bound of each verdict when every stage takes at most STAGE_CYCLES. Stage 1 takes a
  // codeword once it is queued and the one before has moved on to stage 2, which takes it once it
  // has finished the one before.
  function automatic void check_stage_bound(exp_codeword c);
    int late = cycle - c.verdict;
    if (c.loose) begin
      c.verdict = cycle;
      return;
    end
    if (late > verdict_late_max) verdict_late_max = late;
    if (late > VERDICT_SLACK)
      fail($sformatf("frame %0d block %0d decided in cycle %0d, later than %0d with %0d-cycle stages", c.ident,
                     c.index, cycle, c.verdict, STAGE_CYCLES));
    if (cycle < c.stage2) c.stage2 = cycle;
    c.verdict = cycle;
  endfunction

  // Codewords complete as their 16th parity byte arrives
  function automatic void note_complete();
    exp_codeword c;
    int stage1_end;
    while (next_codeword < codewords.size() && codewords[next_codeword].complete <= cycle &&
           codewords[next_codeword].segment == segment) begin
      c = codewords[next_codeword];
      stage1_end = c.complete + QUEUE_DELAY;
      if (previous != null && previous.stage2 > stage1_end) stage1_end = previous.stage2;
      stage1_end += STAGE_CYCLES;
      c.stage2 = stage1_end;
      if (previous != null && previous.verdict > c.stage2) c.stage2 = previous.verdict;
      c.verdict = c.stage2 + STAGE_CYCLES;
      previous = c;
      if (c.kind != CW_NONE) begin
        inflight++;
        if (inflight > inflight_high) inflight_high = inflight;
        if (inflight > CODEWORD_ENTRIES + 2)
          fail($sformatf("%0d codewords complete and undecided, the queue holds %0d", inflight, CODEWORD_ENTRIES));
      end
      next_codeword++;
    end
  endfunction

  function automatic void check_bounds();
    if (buffer_level > buffer_high) buffer_high = buffer_level;
    if (frame_level > frame_high) frame_high = frame_level;
    if (buffer_level > BUFFER_BYTES)
      fail($sformatf("%0d bytes stored and not read, the buffer holds %0d", buffer_level, BUFFER_BYTES));
    if (frame_level > FRAME_ENTRIES)
      fail($sformatf("%0d frames committed and not read, the queue holds %0d", frame_level, FRAME_ENTRIES));
  endfunction

  function automatic void check_quiet();
    for (int s = 0; s < 2; s++) if (byte_out[s].valid !== 1'b0) fail($sformatf("o_byte[%0d] valid in reset", s));
    if (code_drop.valid !== 1'b0) fail("o_code_drop valid in reset");
    if (evt !== '0) fail("o_evt not zero in reset");
  endfunction

  // What was sent before a reset and has not left is lost
  function automatic void drop_segment();
    if (current != null) lost_to_reset++;
    current = null;
    while (frames.size() > 0 && frames[0].segment == segment) begin
      void'(frames.pop_front());
      lost_to_reset++;
    end
    while (drops.size() > 0 && drops[0].segment == segment) void'(drops.pop_front());
    while (verdicts.size() > 0 && verdicts[0].segment == segment) void'(verdicts.pop_front());
    while (next_codeword < codewords.size() && codewords[next_codeword].segment == segment) next_codeword++;
    unread.delete();
    inflight = 0;
    buffer_level = 0;
    frame_level = 0;
    input_bytes = 0;
    previous = null;
    segment++;
  endfunction

  // CLOCK
  // Outputs are checked as they stood in the cycle just ended, then the next cycle's inputs are driven.
  always @(posedge clk) begin
    if (cycle > stim_cycles + DRAIN_CYCLES + 10) $fatal(1, "watchdog: the run did not end after %0d cycles", cycle);
    if (cycle >= 0) begin
      if (quiet) check_quiet();
      else begin
        note_complete();
        for (int s = 0; s < 2; s++) begin
          if ($isunknown(byte_out[s].valid)) fail($sformatf("o_byte[%0d].valid is unknown", s));
          else if (byte_out[s].valid) check_byte(byte_out[s]);
        end
        check_drop();
        check_events();
        check_bounds();
      end
      if (!rst_n && !quiet) drop_segment();
      quiet = !rst_n;
    end
    cycle++;
    if (cycle >= 0) drive_cycle();
  end

  // REPORT
  function automatic void report();
    $display("RESULT: %0d frames delivered and %0d coding drops checked, %0d frames lost to resets", frames_checked,
             drops_checked, lost_to_reset);
    $display("RESULT: %0d codewords, %0d corrected with %0d symbols, %0d failed, %0d buffer drops", total_codewords,
             seen_corrected, seen_symbols, seen_failed, seen_buffer_drops);
    $display("RESULT: largest delay from a frame's last byte to its last byte out %0d cycles (bound %0d)", delay_max,
             DELAY_MAX);
    $display("RESULT: largest coding drop delay %0d cycles", drop_delay_max);
    $display("RESULT: high-water marks against the worst cases of the unit notes: buffer %0d bytes (2,057),",
             buffer_high);
    $display("RESULT:   frame queue %0d (22), codewords undecided %0d (9), decided and unread %0d (13)", frame_high,
             inflight_high, store_high);
    $display("RESULT: verdicts came at most %0d cycles after the %0d-cycle stage bound", verdict_late_max,
             STAGE_CYCLES);
    if (mode == "miscorrect")
      $display("RESULT: codewords with 9 to 12 errors %0d: corrected %0d, failed %0d, each as galois decided",
               total_heavy, heavy_corrected, heavy_failed);

    // Totals hold only without resets, which lose some of them
    if (segment == 0) begin
      if (frames_checked != total_frames)
        fail($sformatf("%0d frames delivered, expected %0d", frames_checked, total_frames));
      if (drops_checked != total_drops) fail($sformatf("%0d coding drops, expected %0d", drops_checked, total_drops));
      if (seen_corrected != total_corrected)
        fail($sformatf("%0d codewords corrected, expected %0d", seen_corrected, total_corrected));
      if (seen_symbols != total_symbols)
        fail($sformatf("%0d symbols corrected, expected %0d", seen_symbols, total_symbols));
      if (seen_failed != total_failed) fail($sformatf("%0d codewords failed, expected %0d", seen_failed, total_failed));
    end
  endfunction

  initial begin
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "+data_dir= is required");
    load_expected();
    stim_fd = $fopen({data_dir, "/stim.txt"}, "r");
    if (stim_fd == 0) $fatal(1, "cannot open %s/stim.txt", data_dir);

    for (int w = 0; w < WATCHERS; w++) watch_byte[w] = 11'($urandom_range(0, w % 4 == 0 ? 70 : 2006));
    cycle = -RESET_CYCLES - 1;
    byte_in = '0;
    ctx_in = '0;
    read_ident = -1;

    wait (stim_done && cycle >= stim_cycles);
    repeat (DRAIN_CYCLES) @(posedge clk);

    if (current != null) fail($sformatf("frame %0d stopped after %0d bytes", current.ident, out_index));
    if (frames.size() > 0)
      fail($sformatf("%0d frames never left, the first is frame %0d", frames.size(), frames[0].ident));
    if (drops.size() > 0) fail($sformatf("%0d coding drops never came, the first of frame %0d", drops.size(),
                                         drops[0].ident));
    if (verdicts.size() > 0)
      fail($sformatf("%0d verdicts never came, the first for frame %0d block %0d", verdicts.size(),
                     verdicts[0].ident, verdicts[0].index));
    report();
    $display("tb_us1g_fec: %0d errors", errors);
    if (errors > 0) $error("tb_us1g_fec: FAILED");
    $finish;
  end

endmodule
