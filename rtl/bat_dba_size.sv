// Footprint F(b) or F1(b) of a byte count: data blocks, codewords, TQ and the burst overheads.
module bat_dba_size
  import bat_pkg::*;
  import bat_dba_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_valid,
    input logic [BYTES_W-1:0] i_bytes,
    input logic               i_rate_1g,
    input logic               i_fec,       // REPORT with 1G FEC, R1 102 in place of 84
    input logic [  SUM_W-1:0] i_lostog,    // read at the output stage
    input logic [  SUM_W-1:0] i_lostog_1g, // read in the second stage

    output logic              o_valid,
    output logic [FOOT_W-1:0] o_foot
);

  localparam int DIV_LATENCY = 4;
  localparam int BLOCKS_W = BYTES_W - 2;  // (b + 299) / 8 of a 22-bit b
  localparam int DIV5_REM_W = $clog2(TQ_DIV);
  localparam int DIV27_REM_W = $clog2(CW_DIV);
  localparam int LATENCY = 11;
  localparam int HALF_W = BYTES_W;  // (b + R1 + 1) >> 1 of a 22-bit b
  localparam int FOOT_1G_SUM_W = HALF_W + 1;

  // D and D + 26 from one shift each, because adding 8 x 26 before the shift
  // commutes with the floor.
  localparam logic [BYTES_W:0] BLOCK_ROUND = (BYTES_W + 1)'(REPORT_BYTES + 7);
  localparam logic [BYTES_W:0] BLOCK_ROUND_CW = (BYTES_W + 1)'(REPORT_BYTES + 7 + 8 * (CW_DIV - 1));

  // DATA BLOCKS
  logic valid_blocks_r;
  logic [BLOCKS_W-1:0] blocks_r;
  logic [BLOCKS_W-1:0] blocks_cw_r;
  // The low three bits are the part of a block the shift drops
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BYTES_W:0] bytes_round;
  logic [BYTES_W:0] bytes_round_cw;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bytes_round = (BYTES_W + 1)'(i_bytes) + BLOCK_ROUND;
  assign bytes_round_cw = (BYTES_W + 1)'(i_bytes) + BLOCK_ROUND_CW;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_blocks_r <= 1'b0;
    end else begin
      valid_blocks_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    blocks_r    <= bytes_round[BYTES_W:3];
    blocks_cw_r <= bytes_round_cw[BYTES_W:3];
  end

  // CODEWORDS
  logic cw_valid;
  logic [DIV_W-1:0] codewords;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIV27_REM_W-1:0] cw_rem_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BLOCKS_W-1:0] blocks_dly_r[DIV_LATENCY];

  bat_dba_recip #(
      .DIVISOR(CW_DIV),
      .IN_W   (DIV_W)
  ) u_div_cw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_blocks_r),
      .i_num  (DIV_W'(blocks_cw_r)),
      .o_valid(cw_valid),
      .o_quot (codewords),
      .o_rem  (cw_rem_unused)
  );

  always_ff @(posedge i_clk) begin
    blocks_dly_r[0] <= blocks_r;
    for (int i = 1; i < DIV_LATENCY; i++) blocks_dly_r[i] <= blocks_dly_r[i-1];
  end

  // LINE BLOCKS PLUS ROUNDING
  // 2 (D + 4C + 2) + 4, so that the floor of a fifth is the ceiling
  logic valid_line_r;
  logic [DIV_W-1:0] line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_line_r <= 1'b0;
    end else begin
      valid_line_r <= cw_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    line_r <= {blocks_dly_r[DIV_LATENCY-1], 1'b0} + {codewords[DIV_W-4:0], 3'b000} + DIV_W'(8);
  end

  // TQ AND OVERHEADS
  logic tq_valid;
  logic [DIV_W-1:0] line_tq;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIV5_REM_W-1:0] tq_rem_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bat_dba_recip #(
      .DIVISOR(TQ_DIV),
      .IN_W   (DIV_W)
  ) u_div_tq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_line_r),
      .i_num  (line_r),
      .o_valid(tq_valid),
      .o_quot (line_tq),
      .o_rem  (tq_rem_unused)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= tq_valid;
    end
  end

  // 1G FOOTPRINT
  // Two line bytes make a TQ, so F1 is a shift and an add. It is held at
  // 2^19 - 1, which is more than any capacity, share or remainder can give,
  // and then delayed to the latency of F.

  // The low bit is the odd line byte that the ceiling rounds up
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALF_W:0] half_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HALF_W-1:0] half_r;
  logic [FOOT_1G_SUM_W-1:0] foot_1g_sum;
  logic [FOOT_W-1:0] foot_1g_dly_r[LATENCY-2];
  logic [LATENCY-2:0] rate_1g_dly_r;

  assign half_sum = (HALF_W + 1)'(i_bytes)
      + (HALF_W + 1)'(i_fec ? REPORT_LINE_1G_FEC + 1 : REPORT_LINE_1G + 1);
  assign foot_1g_sum = FOOT_1G_SUM_W'(half_r) + FOOT_1G_SUM_W'(i_lostog_1g);

  always_ff @(posedge i_clk) begin
    half_r <= half_sum[HALF_W:1];
    foot_1g_dly_r[0] <= foot_1g_sum > FOOT_1G_SUM_W'(FOOT_1G_MAX) ? FOOT_W'(FOOT_1G_MAX)
        : foot_1g_sum[FOOT_W-1:0];
    for (int i = 1; i < LATENCY - 2; i++) foot_1g_dly_r[i] <= foot_1g_dly_r[i-1];
    rate_1g_dly_r <= {rate_1g_dly_r[LATENCY-3:0], i_rate_1g};
  end

  // OUTPUT
  always_ff @(posedge i_clk) begin
    o_foot <= rate_1g_dly_r[LATENCY-2] ? foot_1g_dly_r[LATENCY-3]
        : FOOT_W'(line_tq) + FOOT_W'(i_lostog);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_line_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cw_valid |-> 32'(blocks_dly_r[DIV_LATENCY-1]) * 2 + 32'(codewords) * 8 + 8 < 2 ** DIV_W)
  else $error("bat_dba_size: line block count past the divider width");

  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tq_valid && !rate_1g_dly_r[LATENCY-2] |-> 32'(line_tq) + 32'(i_lostog) < 2 ** FOOT_W)
  else $error("bat_dba_size: footprint past its width");

  // F1 once more, from the ceiling of a division
  int bytes_q[LATENCY];
  logic fec_q[LATENCY];
  logic rate_1g_q[LATENCY];
  int foot_1g_expect;

  always_ff @(posedge i_clk) begin
    bytes_q[0] <= int'(i_bytes);
    fec_q[0] <= i_fec;
    rate_1g_q[0] <= i_rate_1g;
    for (int i = 1; i < LATENCY; i++) begin
      bytes_q[i] <= bytes_q[i-1];
      fec_q[i] <= fec_q[i-1];
      rate_1g_q[i] <= rate_1g_q[i-1];
    end
  end

  always_comb begin
    foot_1g_expect = int'(i_lostog_1g)
        + (bytes_q[LATENCY-1] + (fec_q[LATENCY-1] ? REPORT_LINE_1G_FEC : REPORT_LINE_1G) + 1) / 2;
    if (foot_1g_expect > FOOT_1G_MAX) foot_1g_expect = FOOT_1G_MAX;
  end

  a_foot_1g :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && rate_1g_q[LATENCY-1] |-> int'(o_foot) == foot_1g_expect)
  else $error("bat_dba_size: F1 is %0d, not %0d", $sampled(o_foot), $sampled(foot_1g_expect));
`endif

endmodule
