// Upstream MAC: descramble, decode, frame checks, MPCP and client output.
module bat_us_mac
  import bat_pkg::*;
  import bat_us1g_pkg::*;
  import bat_us_mac_pkg::*;
#(
    parameter bit US1G_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep_busy,

    // Corrected data blocks
    input fec_slot_t  [SLOTS-1:0] i_slot,
    input burst_tag_t             i_tag,

    // Client stream
    output logic [     AXIS_W-1:0] o_tdata,
    output logic [AXIS_KEEP_W-1:0] o_tkeep,
    output logic                   o_tlast,
    output logic [AXIS_USER_W-1:0] o_tuser,
    output logic                   o_tvalid,
    input  logic                   i_tready,

    // Control plane
    output logic       o_msg_valid,
    output mpcp_msg_t  o_msg,
    input  logic       i_msg_ready,
    output logic       o_rpt_valid,
    output report_wr_t o_rpt,
    input  logic       i_rpt_ready,

    // 1G path
    input  us1g_beat_t i_us1g_beat,
    input  logic       i_us1g_beat_valid,
    output logic       o_us1g_beat_ready,
    input  logic       i_us1g_frame,
    input  logic       i_msg1g_valid,
    input  mpcp_msg_t  i_msg1g,
    input  us1g_out_t  i_out1g,
    input  us1g_drop_t i_code1g,

    output evt_vec_t                  o_evt,
    output logic       [         1:0] o_code_count,  // 10G coding drops, 0 to 3
    output evt1g_vec_t                o_evt1g,
    output link_evt_t  [US_LANES-1:0] o_link_evt
);

  // RECEIVE
  fblk_t [SLOTS-1:0] fblk;
  burst_tag_t ftag;

  bat_us_mac_rx u_rx (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_slot (i_slot),
      .i_tag  (i_tag),
      .o_blk  (fblk),
      .o_tag  (ftag)
  );

  // CHECKS
  pblk_t [SLOTS-1:0] pblk;
  logic evt_crc8;
  logic evt_llid;
  logic evt_fcs;
  logic evt_mpcp;
  logic evt_mpcp_drop;
  link_evt_t link_code;
  link_evt_t link_outcome;
  logic msg10_valid;
  mpcp_msg_t msg10;
  logic rpt10_valid;
  report_wr_t rpt10;

  bat_us_mac_frame u_frame (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sweep_busy   (i_sweep_busy),
      .i_blk          (fblk),
      .i_tag          (ftag),
      .o_pblk         (pblk),
      .o_msg_valid    (msg10_valid),
      .o_msg          (msg10),
      .i_msg_ready    (i_msg_ready),
      .o_rpt_valid    (rpt10_valid),
      .o_rpt          (rpt10),
      .i_rpt_ready    (i_rpt_ready),
      .o_code_count   (o_code_count),
      .o_evt_crc8     (evt_crc8),
      .o_evt_llid     (evt_llid),
      .o_evt_fcs      (evt_fcs),
      .o_evt_mpcp     (evt_mpcp),
      .o_evt_mpcp_drop(evt_mpcp_drop),
      .o_link_code    (link_code),
      .o_link_outcome (link_outcome)
  );

  // OUTPUT BUFFER
  logic evt_overflow;
  logic evt_frame;
  logic evt_marked;
  link_evt_t link_overflow;
  link_evt_t link_deliver;
  us1g_beat_t beat1g;
  logic beat1g_valid;
  logic frame1g;

  bat_us_mac_buf u_buf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sweep_busy   (i_sweep_busy),
      .i_pblk         (pblk),
      .i_beat1g       (beat1g),
      .i_beat1g_valid (beat1g_valid),
      .o_beat1g_ready (o_us1g_beat_ready),
      .i_frame1g      (frame1g),
      .o_tdata        (o_tdata),
      .o_tkeep        (o_tkeep),
      .o_tlast        (o_tlast),
      .o_tuser        (o_tuser),
      .o_tvalid       (o_tvalid),
      .i_tready       (i_tready),
      .o_evt_overflow (evt_overflow),
      .o_evt_frame    (evt_frame),
      .o_evt_marked   (evt_marked),
      .o_link_overflow(link_overflow),
      .o_link_deliver (link_deliver)
  );

  // SECOND SOURCE
  link_evt_t link1g;

  if (US1G_EN) begin : g_merge
    assign beat1g       = i_us1g_beat;
    assign beat1g_valid = i_us1g_beat_valid;
    assign frame1g      = i_us1g_frame;

    bat_us_mac_merge u_merge (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_sweep_busy (i_sweep_busy),
        .i_msg10_valid(msg10_valid),
        .i_msg10      (msg10),
        .i_msg1g_valid(i_msg1g_valid),
        .i_msg1g      (i_msg1g),
        .i_out1g      (i_out1g),
        .i_code1g     (i_code1g),
        .o_msg_valid  (o_msg_valid),
        .o_msg        (o_msg),
        .i_msg_ready  (i_msg_ready),
        .o_rpt_valid  (o_rpt_valid),
        .o_rpt        (o_rpt),
        .i_rpt_ready  (i_rpt_ready),
        .o_evt1g      (o_evt1g),
        .o_link1g     (link1g)
    );

    // The merge rebuilds the report from the message
    logic unused_rpt10;
    assign unused_rpt10 = ^{rpt10_valid, rpt10};
  end else begin : g_no_merge
    assign beat1g       = '0;
    assign beat1g_valid = 1'b0;
    assign frame1g      = 1'b0;
    assign o_msg_valid  = msg10_valid;
    assign o_msg        = msg10;
    assign o_rpt_valid  = rpt10_valid;
    assign o_rpt        = rpt10;
    assign o_evt1g      = '0;
    assign link1g       = '0;

    // Without the 1G path its inputs are left unread
    logic unused_1g;
    assign unused_1g = ^{i_us1g_beat, i_us1g_beat_valid, i_us1g_frame, i_msg1g_valid, i_msg1g, i_out1g,
                         i_code1g};
  end

  // EVENTS
  always_comb begin
    o_evt = '0;
    o_evt[EV_US_FRAME] = evt_frame;
    o_evt[EV_US_CRC8_DROP] = evt_crc8;
    o_evt[EV_US_LLID_DROP] = evt_llid;
    o_evt[EV_US_FCS_DROP] = evt_fcs;
    o_evt[EV_US_FEC_MARKED] = evt_marked;
    o_evt[EV_US_OVERFLOW_DROP] = evt_overflow;
    o_evt[EV_US_MPCP] = evt_mpcp;
    o_evt[EV_US_MPCP_DROP] = evt_mpcp_drop;
  end

  // An overflow comes three cycles after its frame ends, when no other
  // outcome of a frame can be on the lane.
  always_comb begin
    o_link_evt                  = '0;
    o_link_evt[US_LANE_CODE]    = link_code;
    o_link_evt[US_LANE_OUTCOME] = link_overflow.valid ? link_overflow : link_outcome;
    o_link_evt[US_LANE_DELIVER] = link_deliver;
    o_link_evt[US_LANE_1G]      = link1g;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_outcome_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(link_overflow.valid && link_outcome.valid))
  else $error("bat_us_mac: overflow and another outcome on one per-link lane");
`endif

endmodule
