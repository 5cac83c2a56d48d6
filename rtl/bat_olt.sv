// Batna-OLT top: downstream, upstream and control plane in one clock domain.
module bat_olt
  import bat_pkg::*;
  import bat_us1g_pkg::*;
#(
    parameter bit DBA_EN   = 1'b1,
    parameter bit STATS_EN = 1'b1,
    parameter bit US1G_EN  = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_presetn,

    // CLIENT DOWNSTREAM
    input  logic [     AXIS_W-1:0] i_ds_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_ds_tkeep,
    input  logic                   i_ds_tlast,
    input  logic [AXIS_USER_W-1:0] i_ds_tuser,
    input  logic                   i_ds_tvalid,
    output logic                   o_ds_tready,

    // CLIENT UPSTREAM
    output logic [     AXIS_W-1:0] o_us_tdata,
    output logic [AXIS_KEEP_W-1:0] o_us_tkeep,
    output logic                   o_us_tlast,
    output logic [AXIS_USER_W-1:0] o_us_tuser,
    output logic                   o_us_tvalid,
    input  logic                   i_us_tready,

    // PMA
    output logic [PMA_W-1:0] o_pma_tx_data,
    output logic             o_pma_tx_laser_en,
    input  logic [PMA_W-1:0] i_pma_rx_data,
    input  logic             i_pma_rx_sd,
    output logic             o_pma_rx_reset,
    input  logic [     15:0] i_pma_rx1g_data,
    output logic             o_pma_rx_rate,

    // APB4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq
);

  // TIME AND CONFIGURATION
  time_t now;
  logic sweep_busy;
  llid_t sweep_addr;
  cfg_t cfg;

  // EVENTS
  evt_vec_t evt_ds_mac;
  evt_vec_t evt_ds_pcs;
  evt_vec_t evt_us_sync;
  evt_vec_t evt_us_fec;
  evt_vec_t evt_us_mac;
  evt_vec_t evt_disc;
  evt_vec_t evt_grant;
  evt_vec_t evt_regs;
  evt_vec_t evt_all;
  logic [4:0] fec_sym_corr;
  logic [1:0] code_count;
  logic cnt_clear;
  logic [EV_N-1:0][31:0] counts;
  logic [31:0] sym_count;
  logic [4:0][31:0] counts_1g;
  logic fec_fatal;

  // PER-LINK EVENTS AND STATISTICS HOST
  link_evt_t [DS_LANES-1:0] link_ds;
  link_evt_t [US_LANES-1:0] link_us;
  link_evt_t [SYNC_LANES-1:0] link_sync;
  link_evt_t link_grant;
  logic stats_cmd_valid;
  stats_cmd_t stats_cmd;
  stats_status_t stats_status;
  logic [MIB_N-1:0][31:0] stats_snap;
  logic stats_host_valid;
  stats_host_t stats_host;
  logic stats_host_ack;
  logic [31:0] stats_host_rdata;

  // LLID STATE
  logic [LLID_N-1:0] llid_registered;
  logic [LLID_N-1:0] llid_active;
  logic [LLID_N-1:0] llid_rate_1g;
  logic [LLID_N-1:0] llid_fec;
  llid_t last_reg;
  llid_t last_dereg;
  logic disc_hold;

  // DOWNSTREAM MAC TO PCS
  xgmii_blk_t [SLOTS-1:0] ds_xgmii;
  ds_side_t [SLOTS-1:0] ds_side;

  // REGISTER AND GATE DESCRIPTORS
  logic reg_valid;
  reg_desc_t reg_desc;
  logic reg_ready;
  logic reg_sent_valid;
  reg_desc_t reg_sent;
  logic gate_valid;
  gate_desc_t gate_desc;
  logic gate_ready;
  logic gate_done_valid;
  gate_done_t gate_done;

  // GRANT REQUESTS
  logic disc_req_valid;
  grant_req_t disc_req;
  logic disc_req_ready;
  logic dba_req_valid;
  grant_req_t dba_req;
  logic dba_req_ready;
  logic hgrant_valid;
  grant_req_t hgrant;
  logic hgrant_ready;
  logic place_valid;
  grant_place_t place;
  tq_t horizon;
  logic rtt_wr_valid;
  rtt_wr_t rtt_wr;

  // EXPECTED ARRIVALS
  logic win_valid;
  win_t win;
  logic win_pop;
  logic win_open;
  logic sched_busy;
  logic place_hold;

  // UPSTREAM BLOCKS
  us_slot_t [SLOTS-1:0] sync_slot;
  burst_tag_t sync_tag;
  fec_slot_t [SLOTS-1:0] fec_slot;
  burst_tag_t fec_tag;

  // 1G PATH
  logic rx_sd;
  us1g_arm_t [1:0] arm1g;
  us1g_pcs_evt_t pcs1g_evt;
  logic [1:0] code_err1g;
  us1g_drop_t code_drop1g;
  us1g_fec_evt_t fec1g_evt;
  logic [3:0] sym1g;
  us1g_out_t out1g;
  logic msg1g_valid;
  mpcp_msg_t msg1g;
  us1g_beat_t beat1g;
  logic beat1g_valid;
  logic beat1g_ready;
  logic frame1g;
  evt1g_vec_t evt1g;

  // MPCP MESSAGES AND REPORTS
  logic msg_valid;
  mpcp_msg_t msg;
  logic msg_ready;
  logic rpt_valid;
  report_wr_t rpt;
  logic rpt_ready;
  logic regs_rpt_ready;
  logic dba_rpt_ready;

  // ALLOCATOR
  logic cfg_wr_valid;
  llid_cfg_wr_t cfg_wr;
  dba_status_t dba_status;
  logic [31:0] dba_passes;
  logic [31:0] dba_rpt_drop;
  logic dba_overload;

  // HOST
  logic hdereg_valid;
  llid_t hdereg_llid;
  logic hdereg_ready;
  logic disc_host_valid;
  host_req_t disc_host;
  logic disc_host_ack;
  logic [31:0] disc_host_rdata;
  logic grant_host_valid;
  host_req_t grant_host;
  logic grant_host_ack;
  logic [31:0] grant_host_rdata;

  bat_time u_time (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_now       (now),
      .o_sweep_busy(sweep_busy),
      .o_sweep_addr(sweep_addr)
  );

  // DOWNSTREAM
  bat_ds_mac u_ds_mac (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_now            (now),
      .i_sweep_busy     (sweep_busy),
      .i_tdata          (i_ds_tdata),
      .i_tkeep          (i_ds_tkeep),
      .i_tlast          (i_ds_tlast),
      .i_tuser          (i_ds_tuser),
      .i_tvalid         (i_ds_tvalid),
      .o_tready         (o_ds_tready),
      .i_llid_registered(llid_registered),
      .i_llid_active    (llid_active),
      .i_reg_valid      (reg_valid),
      .i_reg            (reg_desc),
      .o_reg_ready      (reg_ready),
      .o_reg_sent_valid (reg_sent_valid),
      .o_reg_sent       (reg_sent),
      .i_gate_valid     (gate_valid),
      .i_gate           (gate_desc),
      .o_gate_ready     (gate_ready),
      .o_gate_done_valid(gate_done_valid),
      .o_gate_done      (gate_done),
      .o_xgmii          (ds_xgmii),
      .o_side           (ds_side),
      .o_evt            (evt_ds_mac),
      .o_link_evt       (link_ds)
  );

  bat_ds_pcs u_ds_pcs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sweep_busy  (sweep_busy),
      .i_xgmii       (ds_xgmii),
      .i_side        (ds_side),
      .o_pma_data    (o_pma_tx_data),
      .o_pma_laser_en(o_pma_tx_laser_en),
      .o_fatal       (fec_fatal),
      .o_evt         (evt_ds_pcs)
  );

  // UPSTREAM
  bat_us_sync #(
      .US1G_EN(US1G_EN)
  ) u_us_sync (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_now         (now),
      .i_sweep_busy  (sweep_busy),
      .i_pma_data    (i_pma_rx_data),
      .i_pma_sd      (i_pma_rx_sd),
      .o_pma_rx_reset(o_pma_rx_reset),
      .o_pma_rx_rate (o_pma_rx_rate),
      .o_sd          (rx_sd),
      .i_llid_active (llid_active),
      .i_win_valid   (win_valid),
      .i_win         (win),
      .o_win_pop     (win_pop),
      .o_win_open    (win_open),
      .o_slot        (sync_slot),
      .o_tag         (sync_tag),
      .o_arm1g       (arm1g),
      .i_evt1g       (pcs1g_evt),
      .o_evt         (evt_us_sync),
      .o_link_evt    (link_sync)
  );

  bat_us_fec u_us_fec (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_slot    (sync_slot),
      .i_tag     (sync_tag),
      .o_slot    (fec_slot),
      .o_tag     (fec_tag),
      .o_sym_corr(fec_sym_corr),
      .o_evt     (evt_us_fec)
  );

  bat_us_mac #(
      .US1G_EN(US1G_EN)
  ) u_us_mac (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sweep_busy     (sweep_busy),
      .i_slot           (fec_slot),
      .i_tag            (fec_tag),
      .o_tdata          (o_us_tdata),
      .o_tkeep          (o_us_tkeep),
      .o_tlast          (o_us_tlast),
      .o_tuser          (o_us_tuser),
      .o_tvalid         (o_us_tvalid),
      .i_tready         (i_us_tready),
      .o_msg_valid      (msg_valid),
      .o_msg            (msg),
      .i_msg_ready      (msg_ready),
      .o_rpt_valid      (rpt_valid),
      .o_rpt            (rpt),
      .i_rpt_ready      (rpt_ready),
      .i_us1g_beat      (beat1g),
      .i_us1g_beat_valid(beat1g_valid),
      .o_us1g_beat_ready(beat1g_ready),
      .i_us1g_frame     (frame1g),
      .i_msg1g_valid    (msg1g_valid),
      .i_msg1g          (msg1g),
      .i_out1g          (out1g),
      .i_code1g         (code_drop1g),
      .o_evt            (evt_us_mac),
      .o_code_count     (code_count),
      .o_evt1g          (evt1g),
      .o_link_evt       (link_us)
  );

  // UPSTREAM AT 1.25 GB/S
  if (US1G_EN) begin : g_us1g
    us1g_byte_t [1:0] pcs1g_byte;
    us1g_ctx_t pcs1g_ctx;
    us1g_fec_byte_t [1:0] fec1g_byte;
    us1g_ctx_t fec1g_ctx;

    bat_us1g_pcs u_us1g_pcs (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_now          (now),
        .i_pma_rx1g_data(i_pma_rx1g_data),
        .i_rate1g       (o_pma_rx_rate),
        .i_rx_reset     (o_pma_rx_reset),
        .i_sd           (rx_sd),
        .i_arm1g        (arm1g),
        .o_evt1g        (pcs1g_evt),
        .o_byte         (pcs1g_byte),
        .o_ctx          (pcs1g_ctx),
        .o_code_err     (code_err1g)
    );

    bat_us1g_fec u_us1g_fec (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_byte     (pcs1g_byte),
        .i_ctx      (pcs1g_ctx),
        .o_byte     (fec1g_byte),
        .o_ctx      (fec1g_ctx),
        .o_code_drop(code_drop1g),
        .o_evt      (fec1g_evt),
        .o_sym1g    (sym1g)
    );

    bat_us1g_mac u_us1g_mac (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_byte           (fec1g_byte),
        .i_ctx            (fec1g_ctx),
        .o_out1g          (out1g),
        .o_msg1g_valid    (msg1g_valid),
        .o_msg1g          (msg1g),
        .o_us1g_beat      (beat1g),
        .o_us1g_beat_valid(beat1g_valid),
        .i_us1g_beat_ready(beat1g_ready),
        .o_us1g_frame     (frame1g)
    );
  end else begin : g_no_us1g
    assign pcs1g_evt    = '0;
    assign code_err1g   = '0;
    assign code_drop1g  = '0;
    assign fec1g_evt    = '0;
    assign sym1g        = '0;
    assign out1g        = '0;
    assign msg1g_valid  = 1'b0;
    assign msg1g        = '0;
    assign beat1g       = '0;
    assign beat1g_valid = 1'b0;
    assign frame1g      = 1'b0;

    // The reduced build reads neither the 1G receiver word nor the 1G links
    logic unused_1g;
    assign unused_1g = ^{i_pma_rx1g_data, rx_sd, arm1g, beat1g_ready};
  end

  // CONTROL PLANE
  bat_disc u_disc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_now            (now),
      .i_sweep_busy     (sweep_busy),
      .i_sweep_addr     (sweep_addr),
      .i_msg_valid      (msg_valid),
      .i_msg            (msg),
      .o_msg_ready      (msg_ready),
      .o_req_valid      (disc_req_valid),
      .o_req            (disc_req),
      .i_req_ready      (disc_req_ready),
      .i_place_valid    (place_valid),
      .i_place          (place),
      .i_horizon        (horizon),
      .o_rtt_wr_valid   (rtt_wr_valid),
      .o_rtt_wr         (rtt_wr),
      .o_reg_valid      (reg_valid),
      .o_reg            (reg_desc),
      .i_reg_ready      (reg_ready),
      .i_reg_sent_valid (reg_sent_valid),
      .i_reg_sent       (reg_sent),
      .o_llid_registered(llid_registered),
      .o_llid_active    (llid_active),
      .o_llid_rate_1g   (llid_rate_1g),
      .o_llid_fec       (llid_fec),
      .o_last_reg       (last_reg),
      .o_last_dereg     (last_dereg),
      .o_disc_hold      (disc_hold),
      .i_hdereg_valid   (hdereg_valid),
      .i_hdereg_llid    (hdereg_llid),
      .o_hdereg_ready   (hdereg_ready),
      .i_host_valid     (disc_host_valid),
      .i_host           (disc_host),
      .o_host_ack       (disc_host_ack),
      .o_host_rdata     (disc_host_rdata),
      .o_evt            (evt_disc)
  );

  bat_grant u_grant (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_now            (now),
      .i_sweep_busy     (sweep_busy),
      .i_sweep_addr     (sweep_addr),
      .i_disc_valid     (disc_req_valid),
      .i_disc_req       (disc_req),
      .o_disc_ready     (disc_req_ready),
      .i_llid_rate_1g   (llid_rate_1g),
      .i_dba_valid      (dba_req_valid),
      .i_dba_req        (dba_req),
      .o_dba_ready      (dba_req_ready),
      .i_host_valid     (hgrant_valid),
      .i_host_req       (hgrant),
      .o_host_ready     (hgrant_ready),
      .o_place_valid    (place_valid),
      .o_place          (place),
      .o_horizon        (horizon),
      .i_rtt_wr_valid   (rtt_wr_valid),
      .i_rtt_wr         (rtt_wr),
      .o_gate_valid     (gate_valid),
      .o_gate           (gate_desc),
      .i_gate_ready     (gate_ready),
      .i_gate_done_valid(gate_done_valid),
      .i_gate_done      (gate_done),
      .o_win_valid      (win_valid),
      .o_win            (win),
      .i_win_pop        (win_pop),
      .i_win_open       (win_open),
      .i_place_hold     (place_hold),
      .o_sched_busy     (sched_busy),
      .i_hwin_valid     (grant_host_valid),
      .i_hwin           (grant_host),
      .o_hwin_ack       (grant_host_ack),
      .o_hwin_rdata     (grant_host_rdata),
      .o_evt            (evt_grant),
      .o_link_evt       (link_grant)
  );

  // ALLOCATION ENGINE
  // A REPORT is taken only when the register file and the allocator both
  // take it, so each sees every REPORT that bat_us_mac counts as passed.
  if (DBA_EN) begin : g_dba
    bat_dba u_dba (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_cfg            (cfg),
        .i_now            (now),
        .i_sweep_busy     (sweep_busy),
        .i_sweep_addr     (sweep_addr),
        .i_llid_registered(llid_registered),
        .i_llid_rate_1g   (llid_rate_1g),
        .i_llid_fec       (llid_fec),
        .i_cfg_wr_valid   (cfg_wr_valid),
        .i_cfg_wr         (cfg_wr),
        .i_rpt_valid      (rpt_valid && regs_rpt_ready),
        .i_rpt            (rpt),
        .o_rpt_ready      (dba_rpt_ready),
        .i_horizon        (horizon),
        .o_req_valid      (dba_req_valid),
        .o_req            (dba_req),
        .i_req_ready      (dba_req_ready),
        .o_status         (dba_status),
        .o_passes         (dba_passes),
        .o_rpt_drop       (dba_rpt_drop),
        .o_overload       (dba_overload)
    );
  end else begin : g_no_dba
    assign dba_req_valid = 1'b0;
    assign dba_req       = '0;
    assign dba_rpt_ready = 1'b1;
    assign dba_status    = '0;
    assign dba_passes    = '0;
    assign dba_rpt_drop  = '0;
    assign dba_overload  = 1'b0;
  end

  assign rpt_ready = regs_rpt_ready && dba_rpt_ready;

  bat_regs #(
      .STATS_EN(STATS_EN),
      .US1G_EN (US1G_EN)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_presetn         (i_presetn),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_irq             (o_irq),
      .o_cfg             (cfg),
      .i_now             (now),
      .i_sweep_busy      (sweep_busy),
      .i_sweep_addr      (sweep_addr),
      .i_evt             (evt_all),
      .i_fatal           (fec_fatal),
      .i_disc_hold       (disc_hold),
      .i_llid_registered (llid_registered),
      .i_llid_active     (llid_active),
      .i_last_reg        (last_reg),
      .i_last_dereg      (last_dereg),
      .i_sched_busy      (sched_busy),
      .o_place_hold      (place_hold),
      .o_hgrant_valid    (hgrant_valid),
      .o_hgrant          (hgrant),
      .i_hgrant_ready    (hgrant_ready),
      .o_hdereg_valid    (hdereg_valid),
      .o_hdereg_llid     (hdereg_llid),
      .i_hdereg_ready    (hdereg_ready),
      .i_rpt_valid       (rpt_valid && dba_rpt_ready),
      .i_rpt             (rpt),
      .o_rpt_ready       (regs_rpt_ready),
      .o_disc_host_valid (disc_host_valid),
      .o_disc_host       (disc_host),
      .i_disc_host_ack   (disc_host_ack),
      .i_disc_host_rdata (disc_host_rdata),
      .o_grant_host_valid(grant_host_valid),
      .o_grant_host      (grant_host),
      .i_grant_host_ack  (grant_host_ack),
      .i_grant_host_rdata(grant_host_rdata),
      .o_cfg_wr_valid    (cfg_wr_valid),
      .o_cfg_wr          (cfg_wr),
      .i_dba_status      (dba_status),
      .i_dba_passes      (dba_passes),
      .i_dba_rpt_drop    (dba_rpt_drop),
      .i_dba_overload    (dba_overload),
      .o_cnt_clear       (cnt_clear),
      .i_counts          (counts),
      .i_sym_count       (sym_count),
      .i_counts_1g       (counts_1g),
      .o_stats_cmd_valid (stats_cmd_valid),
      .o_stats_cmd       (stats_cmd),
      .i_stats_status    (stats_status),
      .i_stats_snap      (stats_snap),
      .o_stats_host_valid(stats_host_valid),
      .o_stats_host      (stats_host),
      .i_stats_host_ack  (stats_host_ack),
      .i_stats_host_rdata(stats_host_rdata),
      .o_evt             (evt_regs)
  );

  // STATISTICS
  assign evt_all = evt_ds_mac | evt_ds_pcs | evt_us_sync | evt_us_fec | evt_us_mac | evt_disc
      | evt_grant | evt_regs;

  if (STATS_EN) begin : g_stats
    bat_stats #(
        .US1G_EN(US1G_EN)
    ) u_stats (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_sweep_busy(sweep_busy),
        .i_sweep_addr(sweep_addr),
        .i_evt       (evt_all),
        .i_code_count(code_count),
        .i_sym_corr  (fec_sym_corr),
        .i_cnt_clear (cnt_clear),
        .o_counts    (counts),
        .o_sym_count (sym_count),
        .i_evt1g     (evt1g),
        .i_code_err  (code_err1g),
        .i_fec1g_evt (fec1g_evt),
        .i_sym1g     (sym1g),
        .o_counts_1g (counts_1g),
        .i_ds_link   (link_ds),
        .i_us_link   (link_us),
        .i_sync_link (link_sync),
        .i_grant_link(link_grant),
        .i_cmd_valid (stats_cmd_valid),
        .i_cmd       (stats_cmd),
        .o_status    (stats_status),
        .o_snap      (stats_snap),
        .i_host_valid(stats_host_valid),
        .i_host      (stats_host),
        .o_host_ack  (stats_host_ack),
        .o_host_rdata(stats_host_rdata)
    );
  end else begin : g_stats_port
    bat_stats_port #(
        .US1G_EN(US1G_EN)
    ) u_stats_port (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_evt       (evt_all),
        .i_code_count(code_count),
        .i_sym_corr  (fec_sym_corr),
        .i_clear     (cnt_clear),
        .o_counts    (counts),
        .o_sym_count (sym_count),
        .i_evt1g     (evt1g),
        .i_code_err  (code_err1g),
        .i_fec1g_evt (fec1g_evt),
        .i_sym1g     (sym1g),
        .o_counts_1g (counts_1g)
    );

    // The per-link events have no counter and the statistics host reads zero
    assign stats_status     = '0;
    assign stats_snap       = '0;
    assign stats_host_ack   = 1'b0;
    assign stats_host_rdata = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A raise is taken only on an idle schedule, so nothing is listed or held
  // while placement waits for it
  a_hold_on_idle_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place_hold |-> !win_valid && !win_open)
  else $error("bat_olt: placement hold with a window listed or held");
`endif

endmodule
