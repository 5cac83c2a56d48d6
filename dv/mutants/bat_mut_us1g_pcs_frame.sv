// Equivalence miter of the 1.25 Gb/s delineation stage and a mutated copy, from reset.
module bat_mut_us1g_pcs_frame
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input us1g_dec_t  [CG_PER_CYCLE-1:0] i_dec,
    input us1g_word_t                    i_word
);

  localparam int STATE_W = 91;
  localparam int STATE_RD = 89;  // rd, the second field of state_t
  localparam int HIST = 8;
  localparam logic [2:0] OUTSIDE = 3'd0;  // frame_e of the stage
  localparam logic [2:0] START = 3'd1;

  logic                          gold_lost;
  us1g_pcs_out_t                 gold_out;
  us1g_pcs_early_t               gold_early;
  logic                          gate_lost;
  us1g_pcs_out_t                 gate_out;
  us1g_pcs_early_t               gate_early;
  logic            [STATE_W-1:0] gate_state;
  us1g_pcs_out_t                 gate_out_early;  // out_r, one cycle ahead of o_out
  us1g_dec_t       [   HIST-1:0] gate_hist;

  bat_us1g_pcs_frame u_gold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_dec  (i_dec),
      .i_word (i_word),
      .o_lost (gold_lost),
      .o_out  (gold_out),
      .o_early(gold_early)
  );

  bat_us1g_pcs_frame_gate u_gate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_dec  (i_dec),
      .i_word (i_word),
      .o_lost (gate_lost),
      .o_out  (gate_out),
      .o_early(gate_early),
      .state_r(gate_state),
      .out_r  (gate_out_early),
      .hist_r (gate_hist)
  );

  // START IN RESET
  // Flops without an initial value start free, so both copies are held in
  // reset for the first cycle and compared from the next one.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // INPUTS FROM THE GEARBOX
  // Both inputs are flops of bat_us1g_pcs_align, the code-groups passed
  // through the table lookup of bat_us1g_pcs_dec, which keeps rel.
  // - count is {take && two, take && !two}, so never 3.
  // - finish is lock_r && !examine0_r and take is lock_r && examine0_r, so a
  //   word that ends a burst brings no code-group.
  // - The first code-group's rel is -left_r, and left_r never exceeds 9: a
  //   lock loads 5 - q for q up to 5 or 15 - q for q from 6, and a take
  //   subtracts 4 from 4 or more or adds 6 to less than 4.
  // - The second is taken only when left_r is 4 or more, and its rel is
  //   10 - left_r, so 1 to 6.
  // - word_time is i_now of the cycle before, localTime from bat_time, whose
  //   fifth counts 0 to 4 (time_add in bat_pkg).
  always_comb begin
    assume (i_word.count != 2'd3);
    if (i_word.finish) assume (i_word.count == 2'd0);
    if (i_word.count != 2'd0) assume (i_dec[0].rel >= -6'sd9 && i_dec[0].rel <= 6'sd0);
    if (i_word.count == 2'd2) assume (i_dec[1].rel >= 6'sd1 && i_dec[1].rel <= 6'sd6);
    assume (i_word.word_time.fifth <= 3'd4);
  end

  // OUTPUTS
  always_comb begin
    if (!init_r) begin
      assert (gold_lost == gate_lost);
      assert (gold_out == gate_out);
      assert (gold_early == gate_early);
    end
  end

  // INVARIANTS
  // Facts of the reachable states, proved with the outputs so that the
  // induction does not start from states that reset never leads to.
  // - The copies hold the same history and state, except the running
  //   disparity during a start and outside a burst, where it is set before
  //   it is read again.
  // - The delayed words keep the facts of the gearbox above, and every
  //   code-group in the history has its first UI at -9 to 6 from its word.
  // - An orphan run is open only outside a frame, a burst that reaches the
  //   fourth strike ends in that cycle, and a start has counted exactly its
  //   preamble bytes.
  // The first assertion checks that STATE_RD picks rd.
  logic [STATE_W-1:0] gold_state;
  logic rd_free;

  assign gold_state = u_gold.state_r;
  assign rd_free = !u_gold.state_r.alive || u_gold.state_r.frame == START;

  always_comb begin
    if (!init_r) begin
      assert (gold_state[STATE_RD] == u_gold.state_r.rd);
      assert ({gold_state[STATE_W-1:STATE_RD+1], gold_state[STATE_RD-1:0]}
          == {gate_state[STATE_W-1:STATE_RD+1], gate_state[STATE_RD-1:0]});
      assert (rd_free || gold_state[STATE_RD] == gate_state[STATE_RD]);
      assert (u_gold.out_r == gate_out_early);
      assert (u_gold.hist_r == gate_hist);
      for (int k = 0; k < HIST; k++) begin
        assert (u_gold.hist_r[k].rel >= -6'sd9 && u_gold.hist_r[k].rel <= 6'sd6);
      end
      for (int k = 0; k < 4; k++) begin
        assert (u_gold.word_r[k].count != 2'd3);
        assert (!u_gold.word_r[k].finish || u_gold.word_r[k].count == 2'd0);
        assert (u_gold.word_r[k].word_time.fifth <= 3'd4);
      end
      assert (u_gold.state_r.frame == OUTSIDE || !u_gold.state_r.orphan);
      assert (u_gold.state_r.strikes < 3'(STRIKES_LOST));
      if (u_gold.state_r.frame == START)
        assert (u_gold.state_r.count == 11'(u_gold.state_r.preamble));
    end
  end

endmodule
