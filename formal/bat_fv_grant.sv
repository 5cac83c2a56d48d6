// Proof harness of upstream window placement.
module bat_fv_grant
  import bat_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_sweep_busy,
    input llid_t                   i_sweep_addr,
    input cfg_t                    i_cfg,
    input logic       [LLID_N-1:0] i_llid_rate_1g,     // free in every cycle
    input logic                    i_step,             // localTime advances one TQ
    input logic                    i_disc_valid,
    input grant_req_t              i_disc_req,
    input logic                    i_dba_valid,
    input grant_req_t              i_dba_req,
    input logic                    i_host_valid,
    input grant_req_t              i_host_req,
    input logic                    i_rtt_wr_valid,
    input rtt_wr_t                 i_rtt_wr,
    input logic                    i_gate_ready,
    input logic                    i_gate_done_valid,
    input gate_done_t              i_gate_done,
    input logic                    i_win_pop,
    input logic                    i_hwin_valid,
    input host_req_t               i_hwin
);

  // Farthest ahead of localTime that the schedule may run when a request is
  // offered: 512 listed windows of at most 209,117 TQ each stay below it.
  localparam tq_t HORIZON_MAX = 32'h0800_0000;

  // The list RAM is read ahead of the rest at 512 x 106, without its
  // assertions, so the proof stops here if the list entry changes width.
  localparam int LIST_RAM_WIDTH = 106;

  if ($bits(win_t) - 1 != LIST_RAM_WIDTH) begin : g_list_width
    $error(
        "bat_fv_grant: list entry is %0d bits, proof script reads %0d",
        $bits(
            win_t
        ) - 1,
        LIST_RAM_WIDTH
    );
  end

  // LOCAL TIME
  // Zero after reset and at most one TQ a cycle, as bat_time gives. The
  // induction step starts from any value, which covers the 2^32 wrap.
  time_t now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) now_r <= '0;
    else if (i_step) now_r.tq <= now_r.tq + 1'b1;
  end

  logic disc_ready;
  logic dba_ready;
  logic host_ready;
  logic place_valid;
  grant_place_t place;
  tq_t horizon;
  logic gate_valid;
  gate_desc_t gate;
  logic win_valid;
  win_t win;
  logic hwin_ack;
  logic [31:0] hwin_rdata;
  evt_vec_t evt;

  bat_grant u_grant (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_now            (now_r),
      .i_sweep_busy     (i_sweep_busy),
      .i_sweep_addr     (i_sweep_addr),
      .i_llid_rate_1g   (i_llid_rate_1g),
      .i_disc_valid     (i_disc_valid),
      .i_disc_req       (i_disc_req),
      .o_disc_ready     (disc_ready),
      .i_dba_valid      (i_dba_valid),
      .i_dba_req        (i_dba_req),
      .o_dba_ready      (dba_ready),
      .i_host_valid     (i_host_valid),
      .i_host_req       (i_host_req),
      .o_host_ready     (host_ready),
      .o_place_valid    (place_valid),
      .o_place          (place),
      .o_horizon        (horizon),
      .i_rtt_wr_valid   (i_rtt_wr_valid),
      .i_rtt_wr         (i_rtt_wr),
      .o_gate_valid     (gate_valid),
      .o_gate           (gate),
      .i_gate_ready     (i_gate_ready),
      .i_gate_done_valid(i_gate_done_valid),
      .i_gate_done      (i_gate_done),
      .o_win_valid      (win_valid),
      .o_win            (win),
      .i_win_pop        (i_win_pop),
      .i_win_open       (1'b0),
      .i_place_hold     (1'b0),
      .o_sched_busy     (),
      .i_hwin_valid     (i_hwin_valid),
      .i_hwin           (i_hwin),
      .o_hwin_ack       (hwin_ack),
      .o_hwin_rdata     (hwin_rdata),
      .o_evt            (evt)
  );

  // RESET, SWEEP AND CONFIGURATION
  // Configuration is written before traffic and then held.
  logic init_r = 1'b1;
  logic started_r;
  cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    cfg_r  <= i_cfg;
    if (!i_rst_n) started_r <= 1'b0;
    else if (!i_sweep_busy) started_r <= 1'b1;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n && started_r) assume (!i_sweep_busy);
    if (!init_r) assume (i_cfg == cfg_r);
  end

  // REQUESTERS
  // Each requester holds its offer until it is taken, and offers only while
  // the schedule is within the horizon. The window list is popped only when
  // it has a head, and the host window follows its own handshake.
  logic disc_wait_r;
  logic dba_wait_r;
  logic host_wait_r;
  logic hwin_wait_r;
  grant_req_t disc_req_r;
  grant_req_t dba_req_r;
  grant_req_t host_req_r;
  host_req_t hwin_r;

  always_ff @(posedge i_clk) begin
    disc_wait_r <= i_rst_n && i_disc_valid && !disc_ready;
    dba_wait_r  <= i_rst_n && i_dba_valid && !dba_ready;
    host_wait_r <= i_rst_n && i_host_valid && !host_ready;
    hwin_wait_r <= i_rst_n && i_hwin_valid && !hwin_ack;
    disc_req_r  <= i_disc_req;
    dba_req_r   <= i_dba_req;
    host_req_r  <= i_host_req;
    hwin_r      <= i_hwin;
  end

  always_comb begin
    if (i_rst_n) begin
      if (disc_wait_r) assume (i_disc_valid && i_disc_req == disc_req_r);
      if (dba_wait_r) assume (i_dba_valid && i_dba_req == dba_req_r);
      if (host_wait_r) assume (i_host_valid && i_host_req == host_req_r);
      if (hwin_wait_r) assume (i_hwin_valid && i_hwin == hwin_r);
      if (i_hwin_valid) assume (!i_hwin.write);
      if (i_disc_valid || i_dba_valid || i_host_valid) assume (horizon <= HORIZON_MAX);
      if (i_win_pop) assume (win_valid);
      if (i_gate_done_valid) assume (i_gate_done.count >= 3'd1 && i_gate_done.count <= 3'd4);
    end
  end

endmodule

bind bat_grant_list bat_fv_grant_list_chk u_fv_chk (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .tail_r      (tail_r),
    .head_r      (head_r),
    .rd_ptr_r    (rd_ptr_r),
    .count_r     (count_r),
    .unread_r    (unread_r),
    .rd_pending_r(rd_pending_r),
    .out_valid_r (out_valid_r)
);

bind bat_grant bat_fv_grant_chk #(
    .DRAIN    (DRAIN_TQ),
    .DISC_SPAN(DISC_SPAN_TQ)
) u_fv_chk (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (i_cfg),
    .i_now            (i_now),
    .accept           (accept),
    .req              (req),
    .i_llid_rate_1g   (i_llid_rate_1g),
    .s1_valid_r       (s1_valid_r),
    .s1_flush_r       (s1_flush_r),
    .s1_close_r       (s1_close_r),
    .s2_valid_r       (s2_valid_r),
    .s2_flush_r       (s2_flush_r),
    .s2_close_r       (s2_close_r),
    .s2_place         (s2_place),
    .s2_earliest_r    (s2_earliest_r),
    .s2_span_stop_r   (s2_span_stop_r),
    .s2_span_free_r   (s2_span_free_r),
    .next_free_r      (next_free_r),
    .unit_prev_valid_r(prev_valid_r),
    .unit_prev_end_r  (prev_end_r),
    .s3_append        (s3_append),
    .s3_entry         (s3_entry),
    .gate_push        (gate_push),
    .list_credit_r    (list_credit_r),
    .list_count       (list_count),
    .gate_credit_r    (gate_credit_r),
    .gate_level       (gate_level),
    .group_open_r     (group_open_r),
    .group_count_r    (group_count_r)
);
