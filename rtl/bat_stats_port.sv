// Port event counters, the corrected-symbol count and the 1G path counters.
module bat_stats_port
  import bat_pkg::*;
#(
    parameter  bit US1G_EN   = 1'b0,
    localparam int COUNTS_1G = 5
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  evt_vec_t                  i_evt,
    input  logic     [     1:0]       i_code_count,  // 10G coding drops, 0 to 3
    input  logic     [     4:0]       i_sym_corr,
    input  logic                      i_clear,
    output logic     [EV_N-1:0][31:0] o_counts,
    output logic     [    31:0]       o_sym_count,

    // 1G path, amounts of this cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input evt1g_vec_t i_evt1g,  // bit k adds to counter EV1G_BASE + k
    input logic [1:0] i_code_err,  // invalid code-groups, 0 to 2
    input logic [2:0] i_fec1g_evt,  // codeword corrected, failed, buffer drop
    input logic [3:0] i_sym1g,  // symbols of a corrected codeword
    /* verilator lint_on UNUSEDSIGNAL */
    // US1G_CODE_ERR, FEC1G_CW_CORR, FEC1G_SYMBOLS, FEC1G_CW_FAIL, US1G_BUF_DROP
    output logic [COUNTS_1G-1:0][31:0] o_counts_1g
);

  // 1G counters in register address order
  localparam int C1G_CODE_ERR = 0;
  localparam int C1G_CW_CORR = 1;
  localparam int C1G_SYMBOLS = 2;
  localparam int C1G_CW_FAIL = 3;
  localparam int C1G_BUF_DROP = 4;

  // Bits of the 1G decoder's event port
  localparam int FEC1G_EV_CORR = 0;
  localparam int FEC1G_EV_FAIL = 1;
  localparam int FEC1G_EV_DROP = 2;

  logic [EV_N-1:0][31:0] count_r;
  logic [EV_N-1:0][1:0] amount;
  logic [EV_N-1:0][2:0] step;
  logic [31:0] sym_count_r;

  // EVENT COUNTERS
  // The eight upstream frame counters take the 1G path's pulses as well, so
  // they can add two in a cycle.
  always_comb begin
    for (int n = 0; n < EV_N; n++) begin
      amount[n] = 2'(i_evt[n]);
      if (US1G_EN && n >= EV1G_BASE && n < EV1G_BASE + EV1G_N) begin
        amount[n] = amount[n] + 2'(i_evt1g[n-EV1G_BASE]);
      end
    end
  end

  // No unit pulses EV_US_CODE_DROP, whose 10G drops come as a count
  always_comb begin
    for (int n = 0; n < EV_N; n++) step[n] = 3'(amount[n]);
    step[EV_US_CODE_DROP] = 3'(i_code_count);
    if (US1G_EN) step[EV_US_CODE_DROP] += 3'(i_evt1g[EV_US_CODE_DROP-EV1G_BASE]);
  end

  // An event in the clear cycle counts after the clear, so the counter reads
  // its amount.
  for (genvar n = 0; n < EV_N; n++) begin : g_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[n] <= '0;
      end else if (i_clear) begin
        count_r[n] <= 32'(step[n]);
      end else begin
        count_r[n] <= count_r[n] + 32'(step[n]);
      end
    end
  end

  // CORRECTED SYMBOLS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_count_r <= '0;
    end else if (i_clear) begin
      sym_count_r <= i_evt[EV_FEC_CW_CORR] ? 32'(i_sym_corr) : '0;
    end else if (i_evt[EV_FEC_CW_CORR]) begin
      sym_count_r <= sym_count_r + 32'(i_sym_corr);
    end
  end

  assign o_counts = count_r;
  assign o_sym_count = sym_count_r;

  // 1G COUNTERS
  if (US1G_EN) begin : g_1g
    logic [COUNTS_1G-1:0][31:0] count_1g_r;
    logic [COUNTS_1G-1:0][ 3:0] amount_1g;

    always_comb begin
      amount_1g               = '0;
      amount_1g[C1G_CODE_ERR] = 4'(i_code_err);
      amount_1g[C1G_CW_CORR]  = 4'(i_fec1g_evt[FEC1G_EV_CORR]);
      amount_1g[C1G_SYMBOLS]  = i_sym1g;
      amount_1g[C1G_CW_FAIL]  = 4'(i_fec1g_evt[FEC1G_EV_FAIL]);
      amount_1g[C1G_BUF_DROP] = 4'(i_fec1g_evt[FEC1G_EV_DROP]);
    end

    for (genvar c = 0; c < COUNTS_1G; c++) begin : g_count_1g
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          count_1g_r[c] <= '0;
        end else if (i_clear) begin
          count_1g_r[c] <= 32'(amount_1g[c]);
        end else begin
          count_1g_r[c] <= count_1g_r[c] + 32'(amount_1g[c]);
        end
      end
    end

    assign o_counts_1g = count_1g_r;
  end else begin : g_no_1g
    assign o_counts_1g = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_evt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_evt, i_code_count, i_clear}
  ))
  else $error("bat_stats_port: event vector, coding drops or clear unknown");

  a_sym_with_corr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sym_corr != '0 |-> i_evt[EV_FEC_CW_CORR])
  else $error("bat_stats_port: corrected symbols without EV_FEC_CW_CORR");

  if (US1G_EN) begin : g_1g_checks
    a_1g_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {i_evt1g, i_code_err, i_fec1g_evt, i_sym1g}
    ))
    else $error("bat_stats_port: 1G amounts unknown");

    a_code_err_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_code_err <= 2'd2)
    else $error("bat_stats_port: more than two invalid code-groups in a cycle");

    a_sym1g_with_corr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fec1g_evt[FEC1G_EV_CORR] ? i_sym1g >= 4'd1 && i_sym1g <= 4'd8 : i_sym1g == '0)
    else $error("bat_stats_port: 1G symbol count outside 1 to 8 or without a corrected codeword");

    a_cw_one_verdict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_fec1g_evt[FEC1G_EV_CORR] && i_fec1g_evt[FEC1G_EV_FAIL]))
    else $error("bat_stats_port: 1G codeword both corrected and failed");
  end
`endif

endmodule
