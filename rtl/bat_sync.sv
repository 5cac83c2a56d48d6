// Flop chain synchronizer for one asynchronous input.
module bat_sync #(
    parameter int STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  logic [STAGES-1:0] chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chain_r <= '0;
    else chain_r <= {chain_r[STAGES-2:0], i_d};
  end

  assign o_q = chain_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "bat_sync: STAGES must be at least 2");
  end
`endif

endmodule
