module tb_us_fec;
  import bat_pkg::*;

  localparam int RESET_CYCLES = 4;  // before the first stimulus line
  localparam int DRAIN_CYCLES = 120;
  localparam int TAG_W = $bits(burst_tag_t);

  typedef struct {
    bit               rst;
    us_slot_t [1:0]   slot;
    logic [TAG_W-1:0] tag;
  } stim_t;

  typedef struct {
    int               cycle;        // input cycle of the block
    logic [BLK_W-1:0] blk;
    bit               bad;
    bit               burst_start;
    bit               burst_end;
  } exp_blk_t;

  typedef struct {
    int code;
    int symbols;
  } exp_evt_t;

  typedef struct {
    int               cycle;
    logic [TAG_W-1:0] tag;
  } exp_tag_t;

  stim_t    stim      [$];
  exp_blk_t exp_blocks[$];
  exp_evt_t exp_events[$];
  exp_tag_t exp_tags  [$];
  int       resets    [$];
  int       errors;

  // FILES
  function automatic int open_file(string dir, string name);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "tb_us_fec: cannot open %s/%s", dir, name);
    return fd;
  endfunction

  task automatic read_stimulus(string dir);
    int fd;
    int rst;
    int valid[2];
    int kind[2];
    int cw_start[2];
    int burst_start[2];
    int burst_end[2];
    logic [BLK_W-1:0] blk[2];
    logic [TAG_W-1:0] tag;
    stim_t s;

    for (int i = 0; i < RESET_CYCLES; i++) begin
      s.rst  = 1'b1;
      s.slot = '0;
      s.tag  = '0;
      stim.push_back(s);
    end
    fd = open_file(dir, "us_fec_in.txt");
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %h %d %d %d %d %d %h %h",
        rst,
        valid[0],
        kind[0],
        cw_start[0],
        burst_start[0],
        burst_end[0],
        blk[0],
        valid[1],
        kind[1],
        cw_start[1],
        burst_start[1],
        burst_end[1],
        blk[1],
        tag
    ) == 14) begin
      s.rst = rst != 0;
      for (int n = 0; n < 2; n++) begin
        s.slot[n].valid = valid[n] != 0;
        s.slot[n].kind = blk_kind_e'(kind[n]);
        s.slot[n].cw_start = cw_start[n] != 0;
        s.slot[n].burst_start = burst_start[n] != 0;
        s.slot[n].burst_end = burst_end[n] != 0;
        s.slot[n].blk = blk[n];
      end
      s.tag = tag;
      stim.push_back(s);
    end
    $fclose(fd);
    foreach (stim[i]) if (stim[i].rst) resets.push_back(i);
  endtask

  // A block that is still in the decoder when a reset comes never leaves
  function automatic bit lost(int cycle, int latency);
    foreach (resets[i]) if (resets[i] >= cycle && resets[i] <= cycle + latency) return 1'b1;
    return 1'b0;
  endfunction

  task automatic read_expected(string dir, int latency);
    int fd;
    int cycle;
    int bad;
    int burst_start;
    int burst_end;
    int code;
    int symbols;
    logic [BLK_W-1:0] blk;
    logic [TAG_W-1:0] tag;

    fd = open_file(dir, "us_fec_exp.txt");
    while ($fscanf(
        fd, "%d %h %d %d %d", cycle, blk, bad, burst_start, burst_end
    ) == 5) begin
      cycle += RESET_CYCLES;
      if (!lost(cycle, latency)) begin
        exp_blocks.push_back('{cycle, blk, bad != 0, burst_start != 0, burst_end != 0});
      end
    end
    $fclose(fd);

    fd = open_file(dir, "us_fec_evt.txt");
    while ($fscanf(fd, "%d %d", code, symbols) == 2) exp_events.push_back('{code, symbols});
    $fclose(fd);

    fd = open_file(dir, "us_fec_tag.txt");
    while ($fscanf(
        fd, "%d %h", cycle, tag
    ) == 2) begin
      cycle += RESET_CYCLES;
      if (!lost(cycle, latency)) exp_tags.push_back('{cycle, tag});
    end
    $fclose(fd);
  endtask

  // DUT
  logic clk;
  logic rst_n;
  us_slot_t [SLOTS-1:0] slot_in;
  burst_tag_t tag_in;
  fec_slot_t [SLOTS-1:0] slot_out;
  burst_tag_t tag_out;
  logic [4:0] sym_corr;
  evt_vec_t evt;

  bat_us_fec dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_slot    (slot_in),
      .i_tag     (tag_in),
      .o_slot    (slot_out),
      .o_tag     (tag_out),
      .o_sym_corr(sym_corr),
      .o_evt     (evt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS
  int cycle = 0;

  always_comb begin
    if (cycle < stim.size()) begin
      rst_n   = !stim[cycle].rst;
      slot_in = stim[cycle].slot;
      tag_in  = stim[cycle].tag;
    end else begin
      rst_n   = 1'b1;
      slot_in = '0;
      tag_in  = '0;
    end
  end

  // MONITOR
  int got_blocks;
  int got_codewords[3];
  int got_symbols;
  int latency_min;
  int latency_max;

  task automatic check_slot(int n, fec_slot_t s);
    exp_blk_t e;
    int latency;
    if (!s.valid) return;
    got_blocks++;
    if (exp_blocks.size() == 0) begin
      $error("cycle %0d slot %0d: block out with none expected", cycle, n);
      errors++;
      return;
    end
    e = exp_blocks.pop_front();
    latency = cycle - e.cycle;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (s.blk !== e.blk || s.bad !== e.bad || s.burst_start !== e.burst_start
        || s.burst_end !== e.burst_end) begin
      $error(
          "cycle %0d slot %0d: block %h bad %0d start %0d end %0d, expected %h %0d %0d %0d (in at %0d)",
          cycle, n, s.blk, s.bad, s.burst_start, s.burst_end, e.blk, e.bad, e.burst_start,
          e.burst_end, e.cycle);
      errors++;
    end
    if (s.burst_start) begin
      if (exp_tags.size() == 0) begin
        $error("cycle %0d: burst start with no tag expected", cycle);
        errors++;
      end else if (tag_out !== exp_tags.pop_front().tag) begin
        $error("cycle %0d: wrong tag %h", cycle, tag_out);
        errors++;
      end
    end
  endtask

  task automatic check_events();
    exp_evt_t e;
    int code;
    logic [2:0] fec_bits;
    fec_bits = {evt[EV_FEC_CW_FAIL], evt[EV_FEC_CW_CORR], evt[EV_FEC_CW_OK]};
    if ((evt & ~(evt_vec_t'(1) << EV_FEC_CW_OK) & ~(evt_vec_t'(1) << EV_FEC_CW_CORR)
        & ~(evt_vec_t'(1) << EV_FEC_CW_FAIL)) != '0) begin
      $error("cycle %0d: event outside the decoder's own bits", cycle);
      errors++;
    end
    if (fec_bits == '0) begin
      if (sym_corr !== '0) begin
        $error("cycle %0d: symbol count %0d without a corrected codeword", cycle, sym_corr);
        errors++;
      end
      return;
    end
    if (!$onehot(fec_bits)) begin
      $error("cycle %0d: codeword events %b at once", cycle, fec_bits);
      errors++;
      return;
    end
    code = fec_bits[0] ? 0 : fec_bits[1] ? 1 : 2;
    got_codewords[code]++;
    if (code == 1) got_symbols += int'(sym_corr);
    if (exp_events.size() == 0) begin
      $error("cycle %0d: codeword event with none expected", cycle);
      errors++;
      return;
    end
    e = exp_events.pop_front();
    if (code != e.code || (code == 1 && int'(sym_corr) != e.symbols) || (code != 1 && sym_corr !== '0)) begin
      $error("cycle %0d: codeword event %0d with %0d symbols, expected %0d with %0d", cycle, code,
             sym_corr, e.code, e.symbols);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_slot(0, slot_out[0]);
      check_slot(1, slot_out[1]);
      check_events();
    end
    cycle <= cycle + 1;
  end

  // RUN
  initial begin
    string dir;
    int latency;
    if (!$value$plusargs("data_dir=%s", dir)) dir = ".";
    errors = 0;
    latency = dut.LATENCY;
    latency_min = 1 << 30;
    latency_max = 0;
    read_stimulus(dir);
    read_expected(dir, latency);
    $display("tb_us_fec: %0d cycles, %0d data blocks, %0d codewords expected", stim.size(),
             exp_blocks.size(), exp_events.size());

    wait (cycle == stim.size() + DRAIN_CYCLES);

    if (exp_blocks.size() != 0) begin
      $error("%0d data blocks never left, the first entered at cycle %0d", exp_blocks.size(),
             exp_blocks[0].cycle);
      errors++;
    end
    if (exp_events.size() != 0) begin
      $error("%0d codeword events missing", exp_events.size());
      errors++;
    end
    if (exp_tags.size() != 0) begin
      $error("%0d burst tags never left", exp_tags.size());
      errors++;
    end
    if (latency_min != latency || latency_max != latency) begin
      $error("latency from %0d to %0d cycles, the design states %0d", latency_min, latency_max,
             latency);
      errors++;
    end

    $display("RESULT: us_fec latency %0d cycles", latency_max);
    $display("RESULT: us_fec codewords ok %0d corrected %0d failed %0d, %0d symbols corrected",
             got_codewords[0], got_codewords[1], got_codewords[2], got_symbols);
    $display("tb_us_fec: %0d data blocks out, %0d errors", got_blocks, errors);
    if (errors != 0) $fatal(1, "tb_us_fec: FAILED");
    $display("tb_us_fec: PASSED");
    $finish;
  end

endmodule
