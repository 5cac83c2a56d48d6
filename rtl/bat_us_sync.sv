// Burst receiver: delimiter search, alignment and window check.
module bat_us_sync
  import bat_pkg::*;
  import bat_us1g_pkg::*;
#(
    parameter bit US1G_EN = 1'b1
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input cfg_t  i_cfg,
    input time_t i_now,
    input logic  i_sweep_busy,

    // PMA receive
    input  logic [PMA_W-1:0] i_pma_data,
    input  logic             i_pma_sd,
    output logic             o_pma_rx_reset,
    output logic             o_pma_rx_rate,
    output logic             o_sd,            // synchronized signal detect

    input logic [LLID_N-1:0] i_llid_active,

    // Expected-arrival list
    input  logic i_win_valid,
    input  win_t i_win,
    output logic o_win_pop,
    output logic o_win_open,

    // Aligned blocks to the decoder
    output us_slot_t   [SLOTS-1:0] o_slot,
    output burst_tag_t             o_tag,

    // 1G receiver
    output us1g_arm_t     [1:0] o_arm1g,
    input  us1g_pcs_evt_t       i_evt1g,

    output evt_vec_t                   o_evt,
    output link_evt_t [SYNC_LANES-1:0] o_link_evt
);

  // SIGNAL DETECT
  logic sd;

  bat_sync u_sd_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_pma_sd),
      .o_q    (sd)
  );

  assign o_sd = sd;

  // DELIMITER SEARCH
  logic [PMA_W-1:0] word;
  time_t word_time;
  logic hit;
  logic [7:0] hit_shift;
  ltime_t bd_time;

  bat_us_sync_search u_search (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_data     (i_pma_data),
      .i_now      (i_now),
      .i_tol      (i_cfg.bd_tol),
      .o_word     (word),
      .o_word_time(word_time),
      .o_hit      (hit),
      .o_shift    (hit_shift),
      .o_bd_time  (bd_time)
  );

  // WINDOW CHECK
  logic busy;
  logic start;
  logic [7:0] start_shift;
  logic [1:0] start_wid;
  burst_tag_t start_tag;
  logic close;
  logic [1:0] close_wid;
  logic [2:0] close_over;
  logic evt_ok;
  logic missed_valid;
  llid_t missed_llid;
  logic evt_missed;
  logic evt_unexpected;
  logic evt_dereg;
  logic evt_sd_collision;
  llid_t evt_llid;
  logic hold1g;
  logic [1:0] seen1g;
  logic [1:0][1:0] seen1g_id;
  logic take1g;
  win_t take_win;

  bat_us_sync_win #(
      .US1G_EN(US1G_EN)
  ) u_win (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_now           (i_now),
      .i_sweep_busy    (i_sweep_busy),
      .i_word_time     (word_time),
      .i_hit           (hit),
      .i_shift         (hit_shift),
      .i_bd_time       (bd_time),
      .i_llid_active   (i_llid_active),
      .i_sd            (sd),
      .i_busy          (busy),
      .i_hold1g        (hold1g),
      .i_seen1g        (seen1g),
      .i_seen1g_id     (seen1g_id),
      .i_win_valid     (i_win_valid),
      .i_win           (i_win),
      .o_win_pop       (o_win_pop),
      .o_win_open      (o_win_open),
      .o_start         (start),
      .o_start_shift   (start_shift),
      .o_start_id      (start_wid),
      .o_start_tag     (start_tag),
      .o_close         (close),
      .o_close_id      (close_wid),
      .o_close_over    (close_over),
      .o_missed_valid  (missed_valid),
      .o_missed_llid   (missed_llid),
      .o_pma_rx_reset  (o_pma_rx_reset),
      .o_rate1g        (o_pma_rx_rate),
      .o_take1g        (take1g),
      .o_take_win      (take_win),
      .o_evt_ok        (evt_ok),
      .o_evt_missed    (evt_missed),
      .o_evt_unexpected(evt_unexpected),
      .o_evt_dereg     (evt_dereg),
      .o_evt_collision (evt_sd_collision),
      .o_evt_llid      (evt_llid)
  );

  // ALIGNMENT
  logic evt_cut;
  logic evt_overlap;

  bat_us_sync_align u_align (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_word         (word),
      .i_tol          (i_cfg.bd_tol),
      .i_start        (start),
      .i_start_shift  (start_shift),
      .i_start_wid    (start_wid),
      .i_start_tag    (start_tag),
      .i_close        (close),
      .i_close_wid    (close_wid),
      .i_close_over   (close_over),
      .o_busy         (busy),
      .o_slot         (o_slot),
      .o_tag          (o_tag),
      .o_evt_cut      (evt_cut),
      .o_evt_collision(evt_overlap)
  );

  // 1G SLOTS
  logic evt1g_ok;
  logic evt1g_missed;
  logic evt1g_unexpected;
  logic evt1g_dereg;
  logic evt1g_cut;
  logic evt1g_collision;
  link_evt_t link1g_delim;
  link_evt_t link1g_missed;
  link_evt_t link1g_cut;

  if (US1G_EN) begin : g_arm
    bat_us_sync_arm u_arm (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_cfg           (i_cfg),
        .i_now           (i_now),
        .i_llid_active   (i_llid_active),
        .i_take          (take1g),
        .i_win           (take_win),
        .o_arm1g         (o_arm1g),
        .i_evt1g         (i_evt1g),
        .o_hold          (hold1g),
        .o_seen          (seen1g),
        .o_seen_id       (seen1g_id),
        .o_evt_ok        (evt1g_ok),
        .o_evt_missed    (evt1g_missed),
        .o_evt_unexpected(evt1g_unexpected),
        .o_evt_dereg     (evt1g_dereg),
        .o_evt_cut       (evt1g_cut),
        .o_evt_collision (evt1g_collision),
        .o_link_delim    (link1g_delim),
        .o_link_missed   (link1g_missed),
        .o_link_cut      (link1g_cut)
    );
  end else begin : g_no_arm
    assign o_arm1g          = '0;
    assign hold1g           = 1'b0;
    assign seen1g           = '0;
    assign seen1g_id        = '0;
    assign evt1g_ok         = 1'b0;
    assign evt1g_missed     = 1'b0;
    assign evt1g_unexpected = 1'b0;
    assign evt1g_dereg      = 1'b0;
    assign evt1g_cut        = 1'b0;
    assign evt1g_collision  = 1'b0;
    assign link1g_delim     = '0;
    assign link1g_missed    = '0;
    assign link1g_cut       = '0;

    // The 1G receiver does not exist, so its reports and the popped
    // windows are left unread
    logic unused_1g;
    assign unused_1g = ^{i_evt1g, take1g, take_win};
  end

  // EVENTS
  // Both collision sources can fire in one cycle, so one of them waits.
  // The 1G receiver and the delimiter search never report in one cycle,
  // because the search is off while the 1G receiver reports.
  logic collision_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) collision_held_r <= 1'b0;
    else collision_held_r <= evt_overlap && evt_sd_collision;
  end

  always_comb begin
    o_evt = '0;
    o_evt[EV_BURST_OK] = evt_ok || evt1g_ok;
    o_evt[EV_BURST_MISSED] = evt_missed || evt1g_missed;
    o_evt[EV_BURST_UNEXPECTED] = evt_unexpected || evt1g_unexpected;
    o_evt[EV_BURST_CUT] = evt_cut || evt1g_cut;
    o_evt[EV_BURST_DEREG] = evt_dereg || evt1g_dereg;
    o_evt[EV_COLLISION] = evt_overlap || evt_sd_collision || collision_held_r || evt1g_collision;
  end

  // PER-LINK EVENTS
  // A cut ends the newest burst, or the one before it when the newest has
  // just started. The aligner sees a start one cycle after it is made and
  // counts the cut one cycle after that.
  typedef struct packed {
    llid_t llid;
    logic  disc;
  } burst_link_t;

  burst_link_t last_burst_r;
  burst_link_t prev_burst_r;
  logic start_d1_r;
  burst_link_t cut_burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_burst_r <= '0;
      prev_burst_r <= '0;
      start_d1_r   <= 1'b0;
      cut_burst_r  <= '0;
    end else begin
      if (start) begin
        last_burst_r <= '{llid: start_tag.llid, disc: start_tag.disc};
        prev_burst_r <= last_burst_r;
      end
      start_d1_r  <= start;
      cut_burst_r <= start_d1_r ? prev_burst_r : last_burst_r;
    end
  end

  always_comb begin
    o_link_evt = '0;
    for (int lane = 0; lane < SYNC_LANES; lane++) o_link_evt[lane].inc = 3'd1;
    o_link_evt[SYNC_LANE_DELIM].valid = (evt_ok && !start_tag.disc) || evt_dereg;
    o_link_evt[SYNC_LANE_DELIM].link = evt_llid;
    o_link_evt[SYNC_LANE_DELIM].cnt = evt_ok ? MIB_BURST_OK : MIB_BURST_DEREG;
    o_link_evt[SYNC_LANE_MISSED].valid = missed_valid;
    o_link_evt[SYNC_LANE_MISSED].link = missed_llid;
    o_link_evt[SYNC_LANE_MISSED].cnt = MIB_BURST_MISSED;
    o_link_evt[SYNC_LANE_CUT].valid = evt_cut && !cut_burst_r.disc;
    o_link_evt[SYNC_LANE_CUT].link = cut_burst_r.llid;
    o_link_evt[SYNC_LANE_CUT].cnt = MIB_BURST_CUT;
    if (link1g_delim.valid) o_link_evt[SYNC_LANE_DELIM] = link1g_delim;
    if (link1g_missed.valid) o_link_evt[SYNC_LANE_MISSED] = link1g_missed;
    if (link1g_cut.valid) o_link_evt[SYNC_LANE_CUT] = link1g_cut;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_missed_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) missed_valid |-> o_evt[EV_BURST_MISSED])
  else $error("bat_us_sync: missed window reported without its event");

  a_collision_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      collision_held_r |-> !(evt_overlap || evt_sd_collision))
  else $error("bat_us_sync: three collisions in two cycles");

  a_rates_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((evt_ok || evt_unexpected || evt_dereg || evt_cut || evt_missed || evt_overlap
         || evt_sd_collision || collision_held_r)
        && (evt1g_ok || evt1g_unexpected || evt1g_dereg || evt1g_cut || evt1g_missed
            || evt1g_collision)))
  else $error("bat_us_sync: both receivers counted in one cycle");
`endif

endmodule
