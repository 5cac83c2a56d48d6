// 1G upstream MAC: frame checks, MPCP messages and the 1G output FIFO.
module bat_us1g_mac
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Corrected frames
    input us1g_fec_byte_t [1:0] i_byte,
    input us1g_ctx_t            i_ctx,

    // Frame outcomes and MPCP messages
    output us1g_out_t o_out1g,
    output logic      o_msg1g_valid,
    output mpcp_msg_t o_msg1g,

    // Output FIFO
    output us1g_beat_t o_us1g_beat,
    output logic       o_us1g_beat_valid,
    input  logic       i_us1g_beat_ready,
    output logic       o_us1g_frame
);

  // CHECKS
  logic [1:0] pack_count;
  logic [15:0] pack_data;
  logic pack_close;
  logic pack_mpcp;
  llid_t pack_link;
  logic pack_disc;
  logic decide;
  logic deliver;
  logic err;
  logic fits;

  bat_us1g_mac_frame u_frame (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_byte       (i_byte),
      .i_ctx        (i_ctx),
      .o_count      (pack_count),
      .o_data       (pack_data),
      .o_close      (pack_close),
      .o_mpcp       (pack_mpcp),
      .o_link       (pack_link),
      .o_disc       (pack_disc),
      .o_decide     (decide),
      .o_deliver    (deliver),
      .o_err        (err),
      .i_fits       (fits),
      .o_out1g      (o_out1g),
      .o_msg1g_valid(o_msg1g_valid),
      .o_msg1g      (o_msg1g)
  );

  // OUTPUT FIFO
  bat_us1g_mac_buf u_buf (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_count          (pack_count),
      .i_data           (pack_data),
      .i_close          (pack_close),
      .i_mpcp           (pack_mpcp),
      .i_link           (pack_link),
      .i_disc           (pack_disc),
      .i_decide         (decide),
      .i_deliver        (deliver),
      .i_err            (err),
      .o_fits           (fits),
      .o_us1g_beat      (o_us1g_beat),
      .o_us1g_beat_valid(o_us1g_beat_valid),
      .i_us1g_beat_ready(i_us1g_beat_ready),
      .o_us1g_frame     (o_us1g_frame)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_msg_with_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msg1g_valid == (o_out1g.valid && o_out1g.reason == OUT1G_MPCP))
  else $error("bat_us1g_mac: message and outcome disagree");

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_out1g.valid, o_msg1g_valid, o_us1g_beat_valid, o_us1g_frame}
  ))
  else $error("bat_us1g_mac: control output unknown");

  a_commit_after_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out1g.valid && o_out1g.reason == OUT1G_CLIENT |=> o_us1g_frame)
  else $error("bat_us1g_mac: client frame not committed in the cycle after its outcome");
`endif

endmodule
