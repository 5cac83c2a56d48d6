// Port event counters and the corrected-symbol count.
module bat_stats_port
  import bat_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  evt_vec_t                  i_evt,
    input  logic     [     4:0]       i_sym_corr,
    input  logic                      i_clear,
    output logic     [EV_N-1:0][31:0] o_counts,
    output logic     [    31:0]       o_sym_count
);

  logic [EV_N-1:0][31:0] count_r;
  logic [31:0] sym_count_r;

  // EVENT COUNTERS
  // An event in the clear cycle counts after the clear, so the counter reads one.
  for (genvar n = 0; n < EV_N; n++) begin : g_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[n] <= '0;
      end else if (i_clear) begin
        count_r[n] <= 32'(i_evt[n]);
      end else if (i_evt[n]) begin
        count_r[n] <= count_r[n] + 32'd1;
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

  // ASSERTIONS
`ifndef SYNTHESIS
  a_evt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_evt, i_clear}))
  else $error("bat_stats_port: event vector or clear unknown");

  a_sym_with_corr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sym_corr != '0 |-> i_evt[EV_FEC_CW_CORR])
  else $error("bat_stats_port: corrected symbols without EV_FEC_CW_CORR");
`endif

endmodule
