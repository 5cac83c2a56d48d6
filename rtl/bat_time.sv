// localTime in TQ and fifths, and the table sweep after reset.
module bat_time
  import bat_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    output time_t o_now,
    output logic  o_sweep_busy,
    output llid_t o_sweep_addr
);

  localparam fifth_t CYCLE_FIFTHS = fifth_t'(FIFTHS_PER_CYCLE);
  localparam llid_t SWEEP_LAST = llid_t'(LLID_N - 1);

  time_t now_r;
  logic  sweep_busy_r;
  llid_t sweep_addr_r;

  // LOCAL TIME
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) now_r <= '0;
    else now_r <= time_add(now_r, '0, CYCLE_FIFTHS);
  end

  // SWEEP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_busy_r <= 1'b1;
      sweep_addr_r <= '0;
    end else if (sweep_busy_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (sweep_addr_r == SWEEP_LAST) sweep_busy_r <= 1'b0;
    end
  end

  assign o_now = now_r;
  assign o_sweep_busy = sweep_busy_r;
  assign o_sweep_addr = sweep_addr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fifth_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) now_r.fifth <= 3'd4)
  else $error("bat_time: fifth out of range");

  a_four_fifths :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> 5 * (now_r.tq - $past(
      now_r.tq
  )) + 32'(now_r.fifth) == FIFTHS_PER_CYCLE + 32'($past(
      now_r.fifth
  )))
  else $error("bat_time: localTime did not advance by four fifths");

  a_sweep_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_busy_r && sweep_addr_r == SWEEP_LAST |=> !sweep_busy_r && sweep_addr_r == '0)
  else $error("bat_time: sweep did not end after 256 cycles");
`endif

endmodule
