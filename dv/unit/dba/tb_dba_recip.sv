// Exhaustive check of the reciprocal divider for both divisors the allocator uses.
module tb_dba_recip;
  import tb_dba_pkg::*;

  localparam int IN_W = 21;
  localparam int IN_RANGE = 1 << IN_W;
  localparam int DIV_CW = 27;
  localparam int DIV_TQ = 5;
  localparam int REM_CW_W = $clog2(DIV_CW);
  localparam int REM_TQ_W = $clog2(DIV_TQ);
  localparam int LATENCY_MAX = 64;
  localparam int RANDOM_CYCLES = 40000;
  localparam int ERRORS_MAX = 20;

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic in_valid;
  logic [IN_W-1:0] in_num;
  longint cycle;
  int errors;

  logic [63:0] rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic void fail(input string msg);
    errors++;
    if (errors <= ERRORS_MAX) $display("ERROR tb_dba_recip: %s (cycle %0d)", msg, cycle);
  endfunction

  // DUTS
  logic cw_valid;
  logic [IN_W-1:0] cw_quot;
  logic [REM_CW_W-1:0] cw_rem;
  logic tq_valid;
  logic [IN_W-1:0] tq_quot;
  logic [REM_TQ_W-1:0] tq_rem;

  bat_dba_recip #(
      .DIVISOR(DIV_CW),
      .IN_W   (IN_W)
  ) u_div_cw (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_num  (in_num),
      .o_valid(cw_valid),
      .o_quot (cw_quot),
      .o_rem  (cw_rem)
  );

  bat_dba_recip #(
      .DIVISOR(DIV_TQ),
      .IN_W   (IN_W)
  ) u_div_tq (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_num  (in_num),
      .o_valid(tq_valid),
      .o_quot (tq_quot),
      .o_rem  (tq_rem)
  );

  // SCOREBOARD
  // Each input is queued with its cycle; an output must match the oldest one
  // at the same latency as every earlier output of that divider.
  typedef struct {
    longint cycle;
    int     num;
  } issued_t;

  issued_t cw_q[$];
  issued_t tq_q[$];
  int cw_latency;
  int tq_latency;
  int cw_checked;
  int tq_checked;

  task automatic check_output(input string name, input int divisor, input logic out_valid, input int quot,
                              input int rem, ref issued_t q[$], ref int latency, ref int checked);
    issued_t head;
    int want_quot;
    int want_rem;
    if (q.size() != 0 && cycle - q[0].cycle > longint'(LATENCY_MAX)) begin
      fail($sformatf("%s: no output for input %0d after %0d cycles", name, q[0].num, LATENCY_MAX));
      void'(q.pop_front());
    end
    if (!out_valid) return;
    if ($isunknown({quot, rem})) fail($sformatf("%s: unknown output", name));
    if (q.size() == 0) begin
      fail($sformatf("%s: output with no input", name));
      return;
    end
    head = q.pop_front();
    if (latency < 0) latency = int'(cycle - head.cycle);
    else if (cycle - head.cycle != longint'(latency))
      fail($sformatf("%s: latency %0d, earlier %0d", name, cycle - head.cycle, latency));
    want_quot = bm_dpi_dba_divide(head.num, divisor, want_rem);
    if (quot != want_quot || rem != want_rem)
      fail($sformatf(
           "%s: %0d / %0d gave %0d rem %0d, expected %0d rem %0d",
           name,
           head.num,
           divisor,
           quot,
           rem,
           want_quot,
           want_rem
           ));
    checked++;
  endtask

  // Outputs are checked from the second cycle of a reset, when the reset has
  // reached the registers
  logic rst_prev_n;

  always @(posedge clk) begin
    issued_t entry;
    cycle <= cycle + 1;
    rst_prev_n <= rst_n;
    if (!rst_n) begin
      if (!rst_prev_n && (cw_valid || tq_valid)) fail("output valid in reset");
      cw_q.delete();
      tq_q.delete();
    end else begin
      if ($isunknown({cw_valid, tq_valid})) fail("unknown output valid");
      check_output("divide by 27", DIV_CW, cw_valid, int'(cw_quot), int'(cw_rem), cw_q, cw_latency, cw_checked);
      check_output("divide by 5", DIV_TQ, tq_valid, int'(tq_quot), int'(tq_rem), tq_q, tq_latency, tq_checked);
      if (in_valid) begin
        entry.cycle = cycle;
        entry.num = int'(in_num);
        cw_q.push_back(entry);
        tq_q.push_back(entry);
      end
    end
  end

  // STIMULUS
  task automatic drain();
    in_valid <= 1'b0;
    repeat (LATENCY_MAX + 2) @(posedge clk);
    if (cw_q.size() != 0 || tq_q.size() != 0) fail("inputs left without outputs");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    cycle = 0;
    errors = 0;
    cw_latency = -1;
    tq_latency = -1;
    rst_n = 1'b0;
    rst_prev_n = 1'b0;
    in_valid = 1'b0;
    in_num = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Input in the first cycle after reset, then every value back to back
    for (int n = 0; n < IN_RANGE; n++) begin
      in_valid <= 1'b1;
      in_num   <= IN_W'(n);
      @(posedge clk);
    end
    drain();

    // Random values with gaps
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      in_valid <= rnd() % 3 != 0;
      in_num   <= IN_W'(rnd());
      @(posedge clk);
    end
    drain();

    // Reset with results in flight, then the top of the range again
    for (int i = 0; i < 5; i++) begin
      in_valid <= 1'b1;
      in_num   <= IN_W'(IN_RANGE - 1 - i);
      @(posedge clk);
    end
    rst_n    <= 1'b0;
    in_valid <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (LATENCY_MAX) @(posedge clk);
    for (int n = IN_RANGE - 4096; n < IN_RANGE; n++) begin
      in_valid <= rnd() % 4 != 0;
      in_num   <= IN_W'(n);
      @(posedge clk);
    end
    drain();

    if (cw_checked < IN_RANGE || tq_checked < IN_RANGE) fail("not every input was checked");
    $display("RESULT: divide by 27 latency %0d cycles, %0d results checked", cw_latency, cw_checked);
    $display("RESULT: divide by 5 latency %0d cycles, %0d results checked", tq_latency, tq_checked);
    $display("tb_dba_recip: %0d errors", errors);
    if (errors == 0) $display("tb_dba_recip: PASS");
    else $error("tb_dba_recip: FAIL");
    $finish;
  end

endmodule
