// Division by a constant: reciprocal multiply, then one correction step; o_valid 4 cycles after i_valid.
module bat_dba_recip #(
    parameter int DIVISOR = 27,
    parameter int IN_W = 21
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic [           IN_W-1:0] i_num,
    output logic                       o_valid,
    output logic [           IN_W-1:0] o_quot,
    output logic [$clog2(DIVISOR)-1:0] o_rem
);

  // floor(2^IN_W / DIVISOR) underestimates the quotient by at most one for
  // every input below 2^IN_W, so one compare of the remainder corrects it.
  localparam longint unsigned RECIP = (64'd1 << IN_W) / 64'(DIVISOR);
  localparam int RECIP_W = IN_W;
  localparam int HALF_W = RECIP_W / 2;
  localparam int PROD_W = IN_W + RECIP_W;
  localparam logic [RECIP_W-1:0] RECIP_FULL = RECIP_W'(RECIP);
  localparam logic [RECIP_W-HALF_W-1:0] RECIP_HI = RECIP_FULL[RECIP_W-1:HALF_W];
  localparam logic [HALF_W-1:0] RECIP_LO = RECIP_FULL[HALF_W-1:0];
  localparam int REM_W = $clog2(DIVISOR);
  localparam int REM_EST_W = $clog2(2 * DIVISOR);  // estimate is below 2 DIVISOR
  localparam logic [REM_EST_W-1:0] DIVISOR_EST = REM_EST_W'(DIVISOR);

  localparam int LATENCY = 4;

  logic [LATENCY-1:0] valid_r;

  logic [IN_W-1:0] num1_r;
  logic [PROD_W-HALF_W-1:0] prod_hi_r;
  logic [IN_W+HALF_W-1:0] prod_lo_r;

  logic [IN_W-1:0] num2_r;
  logic [IN_W-1:0] quot2_r;
  // The fraction below the quotient is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PROD_W-1:0] prod;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [REM_EST_W-1:0] rem_est;
  logic fix;

  // VALID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];

  // PARTIAL PRODUCTS
  always_ff @(posedge i_clk) begin
    num1_r    <= i_num;
    prod_hi_r <= (PROD_W - HALF_W)'(i_num) * (PROD_W - HALF_W)'(RECIP_HI);
    prod_lo_r <= (IN_W + HALF_W)'(i_num) * (IN_W + HALF_W)'(RECIP_LO);
  end

  // QUOTIENT ESTIMATE
  assign prod = {prod_hi_r, HALF_W'(0)} + PROD_W'(prod_lo_r);

  always_ff @(posedge i_clk) begin
    num2_r  <= num1_r;
    quot2_r <= prod[PROD_W-1:RECIP_W];
  end

  // REMAINDER ESTIMATE
  // Only the low bits of the remainder are formed, because it fits in them.
  // The correction is applied a stage later to keep the 21-bit increment off
  // the remainder's chain.
  logic [IN_W-1:0] quot3_r;
  logic [REM_EST_W-1:0] rem3_r;
  logic fix3_r;

  assign rem_est = REM_EST_W'(num2_r) - quot2_r[REM_EST_W-1:0] * DIVISOR_EST;
  assign fix = rem_est >= DIVISOR_EST;

  always_ff @(posedge i_clk) begin
    quot3_r <= quot2_r;
    rem3_r  <= rem_est;
    fix3_r  <= fix;
  end

  // CORRECTION
  always_ff @(posedge i_clk) begin
    o_quot <= quot3_r + IN_W'(fix3_r);
    o_rem  <= REM_W'(fix3_r ? rem3_r - DIVISOR_EST : rem3_r);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DIVISOR >= 2 && IN_W >= 2 && IN_W <= 48)
    else $fatal(1, "bat_dba_recip: DIVISOR or IN_W out of range");
  end

  a_remainder_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> 32'(o_rem) < DIVISOR)
  else $error("bat_dba_recip: remainder past the divisor");

  a_estimate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[1] |-> 32'(rem_est) < 2 * DIVISOR)
  else $error("bat_dba_recip: estimate off by more than one");

  a_product_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> 64'(o_quot) * 64'(DIVISOR) + 64'(o_rem) == 64'($past(
      num2_r, 2
  )))
  else $error("bat_dba_recip: quotient and remainder do not give the input back");
`endif

endmodule
