// Footprint F(b) of a byte count: data blocks, codewords, TQ and the burst overheads.
module bat_dba_size
  import bat_pkg::*;
  import bat_dba_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_valid,
    input logic [BYTES_W-1:0] i_bytes,
    input logic [  SUM_W-1:0] i_lostog, // read at the output stage

    output logic              o_valid,
    output logic [FOOT_W-1:0] o_foot
);

  localparam int DIV_LATENCY = 4;
  localparam int BLOCKS_W = BYTES_W - 2;  // (b + 299) / 8 of a 22-bit b
  localparam int DIV5_REM_W = $clog2(TQ_DIV);
  localparam int DIV27_REM_W = $clog2(CW_DIV);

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

  always_ff @(posedge i_clk) begin
    o_foot <= FOOT_W'(line_tq) + FOOT_W'(i_lostog);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_line_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cw_valid |-> 32'(blocks_dly_r[DIV_LATENCY-1]) * 2 + 32'(codewords) * 8 + 8 < 2 ** DIV_W)
  else $error("bat_dba_size: line block count past the divider width");

  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tq_valid |-> 32'(line_tq) + 32'(i_lostog) < 2 ** FOOT_W)
  else $error("bat_dba_size: footprint past its width");
`endif

endmodule
