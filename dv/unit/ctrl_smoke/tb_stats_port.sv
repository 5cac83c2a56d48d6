// Smoke test of bat_stats_port against a counter model.
module tb_stats_port;
  import bat_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  evt_vec_t evt;
  logic [4:0] sym_corr;
  logic [1:0] code_count;
  logic clear;
  logic [EV_N-1:0][31:0] counts;
  logic [31:0] sym_count;

  bat_stats_port u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_evt       (evt),
      .i_sym_corr  (sym_corr),
      .i_code_count(code_count),
      .i_clear     (clear),
      .o_counts    (counts),
      .o_sym_count (sym_count)
  );

  logic [63:0] rng_state;
  int errors;
  int clears;
  int code_max;  // cycles with 3 coding drops
  longint events;
  logic [31:0] model[EV_N];
  logic [31:0] sym_model;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  task automatic compare(input string when);
    for (int n = 0; n < EV_N; n++) begin
      if (counts[n] != model[n]) begin
        errors++;
        $display("ERROR tb_stats_port: %s, counter %0d is %0d, expected %0d", when, n, counts[n],
                 model[n]);
      end
    end
    if (sym_count != sym_model) begin
      errors++;
      $display("ERROR tb_stats_port: %s, symbols %0d, expected %0d", when, sym_count, sym_model);
    end
  endtask

  // US_CODE_DROP takes the amount and never its event bit
  function automatic int amount(input int n);
    return n == EV_US_CODE_DROP ? int'(code_count) : int'(evt[n]);
  endfunction

  // Inputs change one time unit after each edge; the model follows at the edge
  task automatic drive(input int event_pct, input int clear_pct);
    #1;
    evt = '0;
    for (int n = 0; n < EV_N; n++) evt[n] = rnd() % 100 < event_pct;
    sym_corr = evt[EV_FEC_CW_CORR] ? 5'(1 + rnd() % RS_T) : '0;
    code_count = rnd() % 100 < event_pct ? 2'(1 + rnd() % 3) : '0;
    clear = rnd() % 1000 < clear_pct;
    @(posedge clk);
    for (int n = 0; n < EV_N; n++) begin
      if (clear) model[n] = 32'(amount(n));
      else model[n] = model[n] + 32'(amount(n));
      events += longint'(amount(n));
    end
    if (code_count == 2'd3) code_max++;
    if (clear) sym_model = evt[EV_FEC_CW_CORR] ? 32'(sym_corr) : '0;
    else if (evt[EV_FEC_CW_CORR]) sym_model = sym_model + 32'(sym_corr);
    if (clear) clears++;
  endtask

  initial begin
    longint seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'hA076_1D64_78BD_642F ^ 64'(seed);
    errors = 0;
    clears = 0;
    code_max = 0;
    events = 0;
    evt = '0;
    sym_corr = '0;
    code_count = '0;
    clear = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int n = 0; n < EV_N; n++) model[n] = '0;
    sym_model = '0;
    @(posedge clk);
    compare("after reset");

    // Random events with occasional clears
    repeat (20000) begin
      drive(30, 5);
      #1;
      compare("random events");
    end

    // Every event in the clear cycle reads one afterwards, and US_CODE_DROP its amount
    #1;
    evt = '1;
    sym_corr = 5'd7;
    code_count = 2'd3;
    clear = 1'b1;
    @(posedge clk);
    #1;
    evt = '0;
    sym_corr = '0;
    code_count = '0;
    clear = 1'b0;
    for (int n = 0; n < EV_N; n++) model[n] = 32'd1;
    model[EV_US_CODE_DROP] = 32'd3;
    sym_model = 32'd7;
    compare("event in the clear cycle");

    // The event bit of US_CODE_DROP alone
    repeat (100) begin
      #1;
      evt = '0;
      evt[EV_US_CODE_DROP] = 1'b1;
      @(posedge clk);
      #1;
      compare("EV_US_CODE_DROP without an amount");
    end
    evt = '0;

    // Reset in mid-count clears everything
    repeat (50) drive(50, 0);
    #1;
    rst_n = 1'b0;
    evt   = '1;
    code_count = 2'd3;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    evt   = '0;
    code_count = '0;
    for (int n = 0; n < EV_N; n++) model[n] = '0;
    sym_model = '0;
    compare("after reset in mid-count");
    repeat (500) begin
      drive(30, 5);
      #1;
      compare("events after reset");
    end

    if (code_max == 0) begin
      errors++;
      $display("ERROR tb_stats_port: no cycle with 3 coding drops");
    end
    $display("tb_stats_port: %0d events, %0d clears, %0d cycles with 3 coding drops, %0d errors", events,
             clears, code_max, errors);
    if (errors == 0) $display("tb_stats_port: PASS");
    else $error("tb_stats_port: FAIL");
    $finish;
  end

endmodule
