module tb_us1g_pcs;
  import bat_pkg::*;
  import bat_us1g_pkg::*;

  localparam int RESET_CYCLES = 5;
  localparam int FIELDS = 36;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  time_t now;
  logic [UI_PER_WORD-1:0] data;
  logic rate1g;
  logic rx_reset;
  logic sd;
  us1g_arm_t [1:0] arm;
  us1g_pcs_evt_t evt;
  us1g_byte_t [CG_PER_CYCLE-1:0] bytes;
  us1g_ctx_t ctx;
  logic [1:0] code_err;

  bat_us1g_pcs u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_now          (now),
      .i_pma_rx1g_data(data),
      .i_rate1g       (rate1g),
      .i_rx_reset     (rx_reset),
      .i_sd           (sd),
      .i_arm1g        (arm),
      .o_evt1g        (evt),
      .o_byte         (bytes),
      .o_ctx          (ctx),
      .o_code_err     (code_err)
  );

  always #5 clk = ~clk;

  // EXPECTATIONS
  // One row per cycle with output, as the receiver model leaves it
  string data_dir;
  int stim_fd;
  int cycles;
  int expected[$];  // rows of FIELDS numbers, one after another
  int row[FIELDS];  // the row of this cycle
  int errors;
  int cycle;
  int rows_checked;
  int frames_good;
  int frames_dropped;
  int events_seen[6];

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic void load_expected();
    int fd;
    int value[FIELDS];
    int code;
    fd = $fopen({data_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expect.txt", data_dir);
    while (!$feof(
        fd
    )) begin
      code = 0;
      for (int i = 0; i < FIELDS; i++) code += $fscanf(fd, "%d", value[i]);
      if (code == FIELDS) for (int i = 0; i < FIELDS; i++) expected.push_back(value[i]);
      else if (code > 0)
        $fatal(1, "expect.txt: short row after %0d rows", expected.size() / FIELDS);
    end
    $fclose(fd);
  endfunction

  // Inputs of one cycle. Fields are scanned into locals first, because one
  // of the simulators cannot scan into struct members.
  function automatic void drive_cycle();
    int word;
    int rate;
    int reset;
    int detect;
    int sweep;
    int field  [10];
    int code;
    code = $fscanf(stim_fd, "%h %d %d %d %d", word, rate, reset, detect, sweep);
    if (code != 5) $fatal(1, "stim.txt: short row at cycle %0d", cycle);
    rst_n = sweep == 0;
    data = UI_PER_WORD'(word);
    rate1g = rate[0];
    rx_reset = reset[0];
    sd = detect[0];
    for (int s = 0; s < 2; s++) begin
      code = 0;
      for (int i = 0; i < 10; i++) code += $fscanf(stim_fd, "%d", field[i]);
      if (code != 10) $fatal(1, "stim.txt: short slot at cycle %0d", cycle);
      arm[s].valid = (field[0] != 0);
      arm[s].id = 2'(field[1]);
      arm[s].llid = llid_t'(field[2]);
      arm[s].disc = (field[3] != 0);
      arm[s].cancelled = (field[4] != 0);
      arm[s].acc_lo = tq_t'(field[5]);
      arm[s].acc_hi = tq_t'(field[6]);
      arm[s].close = tq_t'(field[7]);
      arm[s].closed = (field[8] != 0);
      arm[s].active = (field[9] != 0);
    end
  endfunction

  // COMPARISON
  // The bad flag is compared only with last, and nothing of an empty slot
  function automatic us1g_byte_t masked(us1g_byte_t b);
    us1g_byte_t m;
    m = b.valid ? b : '0;
    if (!m.last) m.bad = 1'b0;
    return m;
  endfunction

  function automatic void check_byte(us1g_byte_t b, int base, int index);
    us1g_byte_t want;
    us1g_byte_t got;
    want.valid = row[base] != 0;
    want.data = 8'(row[base+1]);
    want.first = row[base+2] != 0;
    want.data_last = row[base+3] != 0;
    want.parity = row[base+4] != 0;
    want.last = row[base+5] != 0;
    want.bad = row[base+6] != 0;
    want = masked(want);
    got = masked(b);
    if (got !== want)
      fail($sformatf(
           "byte %0d: got v%0d %02x f%0d dl%0d p%0d l%0d b%0d, expected v%0d %02x f%0d dl%0d p%0d l%0d b%0d",
           index,
           got.valid,
           got.data,
           got.first,
           got.data_last,
           got.parity,
           got.last,
           got.bad,
           want.valid,
           want.data,
           want.first,
           want.data_last,
           want.parity,
           want.last,
           want.bad
           ));
    if (got.valid && got.last) begin
      if (got.bad) frames_dropped++;
      else frames_good++;
    end
  endfunction

  function automatic void check_cycle();
    logic [5:0] flags;
    logic active;
    flags  = {evt.accept, evt.unexpected, evt.dereg, evt.cut, evt.collision, evt.burst_end};
    active = bytes[0].valid || bytes[1].valid || flags != '0 || code_err != '0;
    while (expected.size() != 0 && expected[0] < cycle) begin
      fail($sformatf("expected output in cycle %0d did not come", expected[0]));
      for (int i = 0; i < FIELDS; i++) void'(expected.pop_front());
    end
    if (expected.size() == 0 || expected[0] != cycle) begin
      if (active)
        fail($sformatf(
             "unexpected output: bytes %0d %0d, events %b, code errors %0d",
             bytes[0].valid,
             bytes[1].valid,
             flags,
             code_err
             ));
      return;
    end
    for (int i = 0; i < FIELDS; i++) row[i] = expected.pop_front();
    rows_checked++;
    check_byte(bytes[0], 1, 0);
    check_byte(bytes[1], 8, 1);
    if (row[15] != 0) begin
      if (ctx.llid !== llid_t'(row[16]) || ctx.disc !== (row[17] != 0) || ctx.start.tq !== tq_t'(row[18])
          || ctx.start.fifth !== fifth_t'(row[19]) || ctx.start.ui !== ui_t'(row[20])
          || ctx.fec !== (row[21] != 0))
        fail($sformatf(
             "context: got llid %0d disc %0d start %0d.%0d.%0d fec %0d, expected %0d %0d %0d.%0d.%0d %0d",
             ctx.llid,
             ctx.disc,
             ctx.start.tq,
             ctx.start.fifth,
             ctx.start.ui,
             ctx.fec,
             row[16],
             row[17],
             row[18],
             row[19],
             row[20],
             row[21]
             ));
    end
    for (int i = 0; i < 6; i++) begin
      if (flags[5-i] !== (row[22+i] != 0))
        fail($sformatf("event %0d: got %0d, expected %0d", i, flags[5-i], row[22+i]));
      if (flags[5-i]) events_seen[i]++;
    end
    if ((evt.accept || evt.dereg || evt.cut) && (evt.id !== 2'(row[28]) || evt.llid !== llid_t'(row[29])))
      fail($sformatf(
           "event slot: got %0d llid %0d, expected %0d llid %0d", evt.id, evt.llid, row[28], row[29]
           ));
    if (evt.accept && (evt.arrival.tq !== tq_t'(row[30]) || evt.arrival.fifth !== fifth_t'(row[31])
        || evt.arrival.ui !== ui_t'(row[32])))
      fail($sformatf(
           "arrival: got %0d.%0d.%0d, expected %0d.%0d.%0d",
           evt.arrival.tq,
           evt.arrival.fifth,
           evt.arrival.ui,
           row[30],
           row[31],
           row[32]
           ));
    if (evt.burst_end && (evt.end_time.tq !== tq_t'(row[33]) || evt.end_time.fifth !== fifth_t'(row[34])))
      fail($sformatf(
           "end cycle: got %0d.%0d, expected %0d.%0d",
           evt.end_time.tq,
           evt.end_time.fifth,
           row[33],
           row[34]
           ));
    if (code_err !== 2'(row[35]))
      fail($sformatf("code errors: got %0d, expected %0d", code_err, row[35]));
  endfunction

  // SEQUENCE
  initial begin
    int tq0;
    int fifth0;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "+data_dir= is required");
    load_expected();
    stim_fd = $fopen({data_dir, "/stim.txt"}, "r");
    if (stim_fd == 0) $fatal(1, "cannot open %s/stim.txt", data_dir);
    if ($fscanf(stim_fd, "%d %d %d", cycles, tq0, fifth0) != 3) $fatal(1, "stim.txt: no header");
    if (expected.size() == 0)
      $fatal(1, "expect.txt holds no output, so the run would check nothing");

    data = '0;
    rate1g = 1'b0;
    rx_reset = 1'b0;
    sd = 1'b0;
    arm = '0;
    now = '{tq: tq_t'(tq0), fifth: fifth_t'(fifth0)};
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      drive_cycle();
      @(negedge clk);
      check_cycle();
      @(posedge clk);
      #1;
      now = time_add(now, '0, fifth_t'(FIFTHS_PER_CYCLE));
    end
    $fclose(stim_fd);

    if (expected.size() != 0)
      fail($sformatf("%0d expected rows never came", expected.size() / FIELDS));
    $display("RESULT: %0d cycles, %0d output rows checked, %0d good and %0d dropped frames",
             cycles, rows_checked, frames_good, frames_dropped);
    $display("RESULT: accept %0d, unexpected %0d, dereg %0d, cut %0d, collision %0d, burst end %0d",
             events_seen[0], events_seen[1], events_seen[2], events_seen[3], events_seen[4],
             events_seen[5]);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
