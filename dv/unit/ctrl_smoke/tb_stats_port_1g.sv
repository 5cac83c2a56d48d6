// Port counters with the 1G path against a counter model, with and without US1G_EN.
module tb_stats_port_1g;
  import bat_pkg::*;

  localparam int COUNTS_1G = 5;
  // Register order of the 1G counters, 0x0184 up
  localparam int C_CODE_ERR = 0;
  localparam int C_CW_CORR = 1;
  localparam int C_SYMBOLS = 2;
  localparam int C_CW_FAIL = 3;
  localparam int C_BUF_DROP = 4;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  evt_vec_t evt;
  evt1g_vec_t evt1g;
  logic [4:0] sym_corr;
  logic [1:0] code_count;
  logic [1:0] code_err;
  logic [2:0] fec1g_evt;
  logic [3:0] sym1g;
  logic clear;
  logic [EV_N-1:0][31:0] counts;
  logic [31:0] sym_count;
  logic [COUNTS_1G-1:0][31:0] counts_1g;
  logic [EV_N-1:0][31:0] counts_10g;
  logic [31:0] sym_count_10g;
  logic [COUNTS_1G-1:0][31:0] counts_1g_off;

  bat_stats_port #(
      .US1G_EN(1'b1)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_evt       (evt),
      .i_sym_corr  (sym_corr),
      .i_code_count(code_count),
      .i_clear     (clear),
      .o_counts    (counts),
      .o_sym_count (sym_count),
      .i_evt1g     (evt1g),
      .i_code_err  (code_err),
      .i_fec1g_evt (fec1g_evt),
      .i_sym1g     (sym1g),
      .o_counts_1g (counts_1g)
  );

  // Without the 1G path the same inputs must leave every count as at 10G
  bat_stats_port #(
      .US1G_EN(1'b0)
  ) u_dut_10g (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_evt       (evt),
      .i_sym_corr  (sym_corr),
      .i_code_count(code_count),
      .i_clear     (clear),
      .o_counts    (counts_10g),
      .o_sym_count (sym_count_10g),
      .i_evt1g     (evt1g),
      .i_code_err  (code_err),
      .i_fec1g_evt (fec1g_evt),
      .i_sym1g     (sym1g),
      .o_counts_1g (counts_1g_off)
  );

  logic [63:0] rng_state;
  int errors;
  int clears;
  int doubles;
  int fours;  // US_CODE_DROP adding 4 in one cycle
  longint events;
  logic [31:0] model[EV_N];
  logic [31:0] model_10g[EV_N];
  logic [31:0] model_1g[COUNTS_1G];
  logic [31:0] sym_model;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic logic in_1g_range(input int n);
    return n >= EV_US_CRC8_DROP && n <= EV_US_MPCP_DROP;
  endfunction

  task automatic compare(input string when);
    for (int n = 0; n < EV_N; n++) begin
      if (counts[n] !== model[n]) begin
        errors++;
        $display("ERROR tb_stats_port_1g: %s, counter %0d is %0d, expected %0d", when, n,
                 counts[n], model[n]);
      end
      if (counts_10g[n] !== model_10g[n]) begin
        errors++;
        $display("ERROR tb_stats_port_1g: %s, 10G build counter %0d is %0d, expected %0d", when,
                 n, counts_10g[n], model_10g[n]);
      end
    end
    for (int c = 0; c < COUNTS_1G; c++) begin
      if (counts_1g[c] !== model_1g[c]) begin
        errors++;
        $display("ERROR tb_stats_port_1g: %s, 1G counter %0d is %0d, expected %0d", when, c,
                 counts_1g[c], model_1g[c]);
      end
      if (counts_1g_off[c] !== '0) begin
        errors++;
        $display("ERROR tb_stats_port_1g: %s, 1G counter %0d of the 10G build is %0d", when, c,
                 counts_1g_off[c]);
      end
    end
    if (sym_count !== sym_model || sym_count_10g !== sym_model) begin
      errors++;
      $display("ERROR tb_stats_port_1g: %s, symbols %0d and %0d, expected %0d", when, sym_count,
               sym_count_10g, sym_model);
    end
  endtask

  function automatic logic [31:0] step(input logic [31:0] value, input int amount, input logic clr);
    return clr ? 32'(amount) : value + 32'(amount);
  endfunction

  // Inputs change one time unit after each edge; the model follows at the edge
  task automatic drive(input int event_pct, input int clear_pct);
    int amount;
    logic verdict;
    #1;
    evt = '0;
    for (int n = 0; n < EV_N; n++) evt[n] = rnd() % 100 < event_pct;
    for (int k = 0; k < EV1G_N; k++) evt1g[k] = rnd() % 100 < event_pct;
    sym_corr = evt[EV_FEC_CW_CORR] ? 5'(1 + rnd() % RS_T) : '0;
    code_count = rnd() % 100 < event_pct ? 2'(1 + rnd() % 3) : '0;
    code_err = 2'(rnd() % 3);
    verdict = rnd() % 100 < event_pct;
    fec1g_evt = '0;
    if (verdict) fec1g_evt[rnd()%2] = 1'b1;
    fec1g_evt[2] = rnd() % 100 < event_pct / 4;
    sym1g = fec1g_evt[0] ? 4'(1 + rnd() % 8) : '0;
    clear = rnd() % 1000 < clear_pct;
    @(posedge clk);
    for (int n = 0; n < EV_N; n++) begin
      // US_CODE_DROP takes the 10G amount and never its event bit
      amount = n == EV_US_CODE_DROP ? int'(code_count) : int'(evt[n]);
      model_10g[n] = step(model_10g[n], amount, clear);
      if (in_1g_range(n)) amount += int'(evt1g[n-EV1G_BASE]);
      if (amount == 2 && n != EV_US_CODE_DROP) doubles++;
      if (amount == 4) fours++;
      model[n] = step(model[n], amount, clear);
      events += longint'(amount);
    end
    model_1g[C_CODE_ERR] = step(model_1g[C_CODE_ERR], int'(code_err), clear);
    model_1g[C_CW_CORR] = step(model_1g[C_CW_CORR], int'(fec1g_evt[0]), clear);
    model_1g[C_SYMBOLS] = step(model_1g[C_SYMBOLS], int'(sym1g), clear);
    model_1g[C_CW_FAIL] = step(model_1g[C_CW_FAIL], int'(fec1g_evt[1]), clear);
    model_1g[C_BUF_DROP] = step(model_1g[C_BUF_DROP], int'(fec1g_evt[2]), clear);
    if (clear) sym_model = evt[EV_FEC_CW_CORR] ? 32'(sym_corr) : '0;
    else if (evt[EV_FEC_CW_CORR]) sym_model = sym_model + 32'(sym_corr);
    if (clear) clears++;
  endtask

  task automatic reset_model();
    for (int n = 0; n < EV_N; n++) begin
      model[n] = '0;
      model_10g[n] = '0;
    end
    for (int c = 0; c < COUNTS_1G; c++) model_1g[c] = '0;
    sym_model = '0;
  endtask

  task automatic idle_inputs();
    evt = '0;
    evt1g = '0;
    sym_corr = '0;
    code_count = '0;
    code_err = '0;
    fec1g_evt = '0;
    sym1g = '0;
    clear = 1'b0;
  endtask

  initial begin
    longint seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h5851_F42D_4C95_7F2D ^ 64'(seed);
    errors = 0;
    clears = 0;
    doubles = 0;
    fours = 0;
    events = 0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_model();
    @(posedge clk);
    compare("after reset");

    // Random amounts with occasional clears
    repeat (20000) begin
      drive(30, 5);
      #1;
      compare("random amounts");
    end

    // Every counter at its largest amount in the clear cycle
    #1;
    evt = '1;
    evt1g = '1;
    sym_corr = 5'd7;
    code_count = 2'd3;
    code_err = 2'd2;
    fec1g_evt = 3'b101;
    sym1g = 4'd8;
    clear = 1'b1;
    @(posedge clk);
    #1;
    idle_inputs();
    for (int n = 0; n < EV_N; n++) begin
      model[n] = in_1g_range(n) ? 32'd2 : 32'd1;
      model_10g[n] = 32'd1;
    end
    model[EV_US_CODE_DROP] = 32'd4;
    model_10g[EV_US_CODE_DROP] = 32'd3;
    model_1g[C_CODE_ERR] = 32'd2;
    model_1g[C_CW_CORR] = 32'd1;
    model_1g[C_SYMBOLS] = 32'd8;
    model_1g[C_CW_FAIL] = 32'd0;
    model_1g[C_BUF_DROP] = 32'd1;
    sym_model = 32'd7;
    compare("amounts in the clear cycle");

    // Wrap at 2^32
    force u_dut.count_r = '1;
    #1;
    release u_dut.count_r;
    for (int n = 0; n < EV_N; n++) model[n] = 32'hFFFF_FFFF;
    #1;
    evt = '0;
    evt[EV_US_FCS_DROP] = 1'b1;
    evt1g = '0;
    evt1g[EV_US_FCS_DROP-EV1G_BASE] = 1'b1;
    @(posedge clk);
    #1;
    idle_inputs();
    for (int n = 0; n < EV_N; n++) model_10g[n] = model_10g[n] + 32'(n == EV_US_FCS_DROP);
    model[EV_US_FCS_DROP] = 32'd1;
    compare("wrap by two");

    force u_dut.count_r = '1;
    #1;
    release u_dut.count_r;
    for (int n = 0; n < EV_N; n++) model[n] = 32'hFFFF_FFFF;
    #1;
    code_count = 2'd3;
    evt1g[EV_US_CODE_DROP-EV1G_BASE] = 1'b1;
    @(posedge clk);
    #1;
    idle_inputs();
    model_10g[EV_US_CODE_DROP] = model_10g[EV_US_CODE_DROP] + 32'd3;
    model[EV_US_CODE_DROP] = 32'd3;
    compare("wrap by four");

    // The event bit of US_CODE_DROP alone, with and without the 1G bit
    repeat (200) begin
      #1;
      evt[EV_US_CODE_DROP] = 1'b1;
      evt1g[EV_US_CODE_DROP-EV1G_BASE] = rnd() % 2 == 1;
      @(posedge clk);
      if (evt1g[EV_US_CODE_DROP-EV1G_BASE]) model[EV_US_CODE_DROP] = model[EV_US_CODE_DROP] + 1;
      #1;
      compare("EV_US_CODE_DROP without an amount");
    end
    idle_inputs();

    // Reset in mid-count clears everything
    repeat (50) drive(50, 0);
    #1;
    rst_n = 1'b0;
    evt = '1;
    evt1g = '1;
    code_count = 2'd3;
    code_err = 2'd2;
    fec1g_evt = 3'b101;
    sym1g = 4'd3;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle_inputs();
    reset_model();
    compare("after reset in mid-count");
    repeat (500) begin
      drive(30, 5);
      #1;
      compare("amounts after reset");
    end

    if (doubles == 0 || fours == 0) begin
      errors++;
      $display("ERROR tb_stats_port_1g: no counter took two events in one cycle, or US_CODE_DROP never took 4");
    end
    $display("tb_stats_port_1g: %0d events, %0d doubles, %0d cycles adding 4 coding drops, %0d clears, %0d errors",
             events, doubles, fours, clears, errors);
    if (errors == 0) $display("tb_stats_port_1g: PASS");
    else $error("tb_stats_port_1g: FAIL");
    $finish;
  end

endmodule
