// 1.25 Gb/s receiver: alignment, 8b/10b decoding, delineation and burst decision.
module bat_us1g_pcs
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input time_t i_now,

    input logic [UI_PER_WORD-1:0] i_pma_rx1g_data,

    // From bat_us_sync
    input  logic                i_rate1g,
    input  logic                i_rx_reset,
    input  logic                i_sd,
    input  us1g_arm_t     [1:0] i_arm1g,
    output us1g_pcs_evt_t       o_evt1g,

    // Frames to bat_us1g_fec
    output us1g_byte_t [CG_PER_CYCLE-1:0] o_byte,
    output us1g_ctx_t                     o_ctx,
    output logic       [             1:0] o_code_err
);

  us1g_cg_t    [CG_PER_CYCLE-1:0] cg;
  us1g_word_t                     cg_word;
  us1g_dec_t   [CG_PER_CYCLE-1:0] dec;
  us1g_pcs_out_t                      out;
  us1g_early_t                    early;
  logic                           lost;

  bat_us1g_pcs_align u_align (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_now     (i_now),
      .i_data    (i_pma_rx1g_data),
      .i_rate1g  (i_rate1g),
      .i_rx_reset(i_rx_reset),
      .i_sd      (i_sd),
      .i_lost    (lost),
      .o_cg      (cg),
      .o_word    (cg_word)
  );

  bat_us1g_pcs_dec u_dec (
      .i_cg (cg),
      .o_dec(dec)
  );

  bat_us1g_pcs_frame u_frame (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_dec  (dec),
      .i_word (cg_word),
      .o_lost (lost),
      .o_out  (out),
      .o_early(early)
  );

  bat_us1g_pcs_win u_win (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_now     (i_now),
      .i_arm1g   (i_arm1g),
      .i_out     (out),
      .i_early   (early),
      .o_evt1g   (o_evt1g),
      .o_byte    (o_byte),
      .o_ctx     (o_ctx),
      .o_code_err(o_code_err)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bytes_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_byte[1].valid |-> o_byte[0].valid)
  else $error("bat_us1g_pcs: second byte slot used alone");

  // A frame that a fall of the rate ends gets its zero byte in the 8th cycle
  // after the fall, so the check starts in the 10th.
  a_quiet_off_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rate1g [* 10] |-> !o_byte[0].valid && !o_evt1g.accept)
  else $error("bat_us1g_pcs: output while the receiver runs at 10 Gb/s");
`endif

endmodule
