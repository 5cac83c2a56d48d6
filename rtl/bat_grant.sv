// Grant placement in upstream arrival time, GATE building and the expected-arrival list.
module bat_grant
  import bat_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    // Only the burst overheads, the tolerance and the leads are read, and now in whole TQ
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t  i_cfg,
    input time_t i_now,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    // Upstream rate of each LLID, all 10G when left open
    input logic [LLID_N-1:0] i_llid_rate_1g,

    // Grant requests, discovery first, then the allocator, then the host
    input  logic       i_disc_valid,
    input  grant_req_t i_disc_req,
    output logic       o_disc_ready,
    input  logic       i_dba_valid,
    input  grant_req_t i_dba_req,
    output logic       o_dba_ready,
    input  logic       i_host_valid,
    input  grant_req_t i_host_req,
    output logic       o_host_ready,

    // Placement of discovery requests
    output logic         o_place_valid,
    output grant_place_t o_place,
    output tq_t          o_horizon,

    input logic    i_rtt_wr_valid,
    input rtt_wr_t i_rtt_wr,

    // GATEs to the downstream MAC
    output logic       o_gate_valid,
    output gate_desc_t o_gate,
    input  logic       i_gate_ready,
    input  logic       i_gate_done_valid,
    input  gate_done_t i_gate_done,

    // Expected arrivals to the burst receiver
    output logic o_win_valid,
    output win_t o_win,
    input  logic i_win_pop,
    input  logic i_win_open,   // the burst receiver holds a popped window

    // Raises of WIN_TOL and the receiver reset lead
    input  logic i_place_hold,
    output logic o_sched_busy,

    // Host window
    input  logic             i_hwin_valid,
    input  host_req_t        i_hwin,
    output logic             o_hwin_ack,
    output logic      [31:0] o_hwin_rdata,

    output evt_vec_t  o_evt,
    output link_evt_t o_link_evt
);

  localparam tq_t DRAIN_TQ = 32'd200;  // GATE queue drain bound
  localparam tq_t DISC_SPAN_TQ = 32'd12512;  // longest RTT with Lds and rounding
  localparam int GROUP_WAIT = 8;  // cycles an open host group waits for its next request
  localparam int GROUP_ROOM = GATE_GRANTS_MAX;  // list entries a group's first request needs
  localparam int HOLD_HOST = (GATE_GRANTS_MAX - 1) * GROUP_WAIT;  // longest host group, cycles
  localparam int HOLD_PORT = GATE_GRANTS_MAX - 1;  // longest allocator or discovery group
  localparam int WIN_TOL_MARGIN = 4;  // TQ of burst overhead beyond WIN_TOL for the decoder
  localparam int RESET_TAIL_TQ = 7;  // reset hold of a burst past its window end plus WIN_TOL
  localparam int OVH_W = 17;  // sum of two 16-bit burst overheads, or of the reset lead and WIN_TOL
  localparam int LEAD_TAIL_TQ = 6;  // cycles from now to the first possible pulse, in whole TQ
  localparam int EARLY_W = 18;  // GATE_LEAD + RTT + 200, or LEAD + 6
  localparam int TOL_W = 9;  // WIN_TOL plus its margin, or twice WIN_TOL
  localparam int IDX_W = $clog2(WIN_LIST_DEPTH);
  localparam int CNT_W = $clog2(WIN_LIST_DEPTH + 1);
  localparam int GCNT_W = $clog2(GATE_GRANTS_MAX + 1);
  localparam int GCREDIT_W = $clog2(GATE_FIFO_DEPTH + 1);
  localparam int GATE_W = $bits(gate_desc_t);

  typedef enum logic [1:0] {
    SRC_DISC = 2'd0,
    SRC_DBA  = 2'd1,
    SRC_HOST = 2'd2
  } src_e;

  // ARBITRATION AND GROUPING
  grant_req_t req;
  src_e req_src;
  logic req_valid;
  logic req_fits;
  logic req_closes;
  logic req_opens;
  logic list_room;
  logic run;
  logic rtt_free;
  logic accept;
  logic flush;
  logic group_open_r;
  src_e group_src_r;
  llid_t group_llid_r;
  logic [15:0] group_rtt_r;  // RTT read for the group's first request
  logic [GCNT_W-1:0] group_count_r;
  logic [$clog2(GROUP_WAIT)-1:0] group_wait_r;
  logic group_wait_done;
  logic group_stop;
  logic [CNT_W-1:0] list_credit_r;
  logic [GCREDIT_W-1:0] gate_credit_r;
  logic list_popped;
  logic gate_popped;

  // GAP
  logic [OVH_W-1:0] cfg_off_guard_r;
  logic [OVH_W-1:0] cfg_bd_off_r;
  logic [TOL_W-1:0] cfg_need_r;
  logic [TOL_W-1:0] cfg_tol_pair_r;  // two WIN_TOL
  logic [OVH_W-1:0] cfg_reset_clear_r;  // RX_RESET_LEAD + WIN_TOL + reset tail
  logic [OVH_W-1:0] shortfall;
  logic [OVH_W-1:0] gap_off_reset;
  logic [OVH_W-1:0] gap_tol_decode;
  logic [OVH_W-1:0] gap_r;
  logic [OVH_W-1:0] bd_off_r;
  logic [OVH_W-1:0] cfg_off_guard_1g_r;
  logic [OVH_W-1:0] cfg_bd_off_1g_r;
  logic [OVH_W-1:0] gap_off_reset_1g;
  logic [OVH_W-1:0] gap_1g_r;
  logic [OVH_W-1:0] bd_off_1g_r;
  logic req_rate_1g;
  logic [OVH_W-1:0] s1_gap;
  logic [OVH_W-1:0] s1_bd_off;

  // PIPELINE
  logic s1_valid_r;
  logic s1_flush_r;
  logic s1_close_r;
  logic s1_join_r;
  src_e s1_src_r;
  logic s1_disc_r;
  logic s1_rate_1g_r;
  llid_t s1_llid_r;
  logic [15:0] s1_len_r;
  logic [15:0] ram_rtt;
  logic [15:0] s1_rtt_read;
  tq_t s1_rtt;

  logic s2_valid_r;
  logic s2_flush_r;
  logic s2_close_r;
  src_e s2_src_r;
  logic s2_disc_r;
  logic s2_rate_1g_r;
  llid_t s2_llid_r;
  logic [15:0] s2_len_r;
  tq_t s2_rtt_r;
  tq_t s2_earliest_r;
  logic [EARLY_W-1:0] lead_path;
  logic [EARLY_W-1:0] pulse_path;
  tq_t s2_span_stop_r;
  tq_t s2_span_free_r;
  tq_t s2_bd_off_r;
  logic s2_place;
  logic free_behind;  // next_free is before the earliest arrival
  tq_t arrival;
  tq_t arrival_free;
  tq_t arrival_bd;
  tq_t arrival_stop;
  tq_t arrival_onu;
  tq_t next_free_r;

  logic s3_valid_r;
  logic s3_flush_r;
  logic s3_close_r;
  src_e s3_src_r;
  logic s3_disc_r;
  logic s3_rate_1g_r;
  llid_t s3_llid_r;
  logic [15:0] s3_len_r;
  tq_t s3_start_r;
  tq_t s3_bd_r;
  tq_t s3_stop_r;
  tq_t s3_onu_start_r;
  tq_t horizon_r;

  // GATE ASSEMBLY
  logic [IDX_W-1:0] tail_idx;
  logic [CNT_W-1:0] list_count;
  win_t s3_entry;
  logic s3_append;
  gate_desc_t gate_r;
  gate_desc_t gate_nxt;
  logic gate_open_r;
  logic gate_push;
  gate_desc_t gate_push_desc;
  logic [GCREDIT_W-1:0] gate_level;
  logic gate_fifo_ready;

  assign run = i_rst_n && !i_sweep_busy;

  // An open group is served alone, so no other request can come between its grants
  always_comb begin
    if (group_open_r) req_src = group_src_r;
    else if (i_disc_valid) req_src = SRC_DISC;
    else if (i_dba_valid) req_src = SRC_DBA;
    else req_src = SRC_HOST;

    case (req_src)
      SRC_DISC: begin
        req       = i_disc_req;
        req_valid = i_disc_valid;
      end
      SRC_DBA: begin
        req       = i_dba_req;
        req_valid = i_dba_valid;
      end
      default: begin
        req       = i_host_req;
        req_valid = i_host_valid;
      end
    endcase
  end

  // A discovery window always has a GATE of its own. A request joins the open
  // group only when it is for the same LLID.
  assign req_fits = !group_open_r || (!req.disc && req.llid == group_llid_r);
  assign req_closes = req.disc || req.last || group_count_r == GCNT_W'(GATE_GRANTS_MAX - 1);
  assign req_opens = !group_open_r && !req_closes;
  assign group_wait_done = group_wait_r == $bits(group_wait_r)'(GROUP_WAIT - 1);

  // A group's first request takes list room for the whole group and one GATE
  // FIFO slot. Nothing else is taken while the group is open, so its later
  // grants and its close never wait.
  assign list_room = req_opens ? list_credit_r >= CNT_W'(GROUP_ROOM) : list_credit_r != '0;

  assign accept = run && !i_place_hold && req_valid && req_fits
      && (req.disc || group_open_r || rtt_free) && list_room && gate_credit_r != '0;

  // The allocator offers the second half of a split grant in the cycle after
  // the first, so a group of the allocator or of discovery ends as soon as its
  // source stops offering. The host writes one grant per APB access and keeps
  // the timeout.
  always_comb begin
    if (!req_valid) group_stop = group_src_r != SRC_HOST || group_wait_done;
    else if (!req_fits) group_stop = 1'b1;
    else group_stop = group_src_r == SRC_HOST && group_wait_done;
  end

  assign flush = run && group_open_r && !accept && group_stop && gate_credit_r != '0;

  assign o_disc_ready = accept && req_src == SRC_DISC;
  assign o_dba_ready = accept && req_src == SRC_DBA;
  assign o_host_ready = accept && req_src == SRC_HOST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_open_r  <= 1'b0;
      group_src_r   <= SRC_DISC;
      group_llid_r  <= '0;
      group_count_r <= '0;
      group_wait_r  <= '0;
    end else if (accept) begin
      group_open_r  <= !req_closes;
      group_src_r   <= req_src;
      group_llid_r  <= req.llid;
      group_count_r <= req_closes ? '0 : group_count_r + 1'b1;
      group_wait_r  <= '0;
    end else if (flush) begin
      group_open_r  <= 1'b0;
      group_count_r <= '0;
      group_wait_r  <= '0;
    end else if (group_open_r && !group_wait_done) begin
      group_wait_r <= group_wait_r + 1'b1;
    end
  end

  // CREDITS
  // A list slot is taken at accept and a GATE FIFO slot at every token that
  // will push a GATE, so neither can overflow once the token is in flight.
  assign gate_popped = o_gate_valid && i_gate_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_credit_r <= CNT_W'(WIN_LIST_DEPTH);
      gate_credit_r <= GCREDIT_W'(GATE_FIFO_DEPTH);
    end else begin
      list_credit_r <= list_credit_r - CNT_W'(accept) + CNT_W'(list_popped);
      gate_credit_r <= gate_credit_r - GCREDIT_W'((accept && req_closes) || flush)
          + GCREDIT_W'(gate_popped);
    end
  end

  // SCHEDULE BUSY
  // Left without a register stage so that a request shows in the first cycle
  // it is offered. A list credit is in use from the cycle after its request
  // is taken until its window is popped, and the burst receiver's flag takes
  // over from the cycle after the pop.
  assign o_sched_busy = i_disc_valid || i_dba_valid || i_host_valid
      || list_credit_r != CNT_W'(WIN_LIST_DEPTH) || i_win_open;

  // RTT READ
  bat_grant_rtt u_rtt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sweep_busy(i_sweep_busy),
      .i_sweep_addr(i_sweep_addr),
      .i_wr_valid  (i_rtt_wr_valid),
      .i_wr        (i_rtt_wr),
      .o_rd_free   (rtt_free),
      .i_rd_en     (accept && !req.disc && !group_open_r),
      .i_rd_llid   (req.llid),
      .o_rd_rtt    (ram_rtt),
      .i_hwin_valid(i_hwin_valid),
      .i_hwin      (i_hwin),
      .o_hwin_ack  (o_hwin_ack),
      .o_hwin_rdata(o_hwin_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_flush_r <= 1'b0;
      s1_close_r <= 1'b0;
      s1_join_r  <= 1'b0;
    end else begin
      s1_valid_r <= accept || flush;
      s1_flush_r <= flush;
      s1_close_r <= flush || req_closes;
      s1_join_r  <= accept && group_open_r;
    end
  end

  // A discovery window has the rate it was opened for, and any other window
  // the rate of its LLID as the request is taken.
  assign req_rate_1g = req.disc ? req.rate_1g : i_llid_rate_1g[req.llid];

  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_src_r     <= req_src;
      s1_disc_r    <= req.disc;
      s1_rate_1g_r <= req_rate_1g;
      s1_llid_r    <= req.llid;
      s1_len_r     <= req.len;
    end
  end

  // GAP AFTER EACH WINDOW
  // Two stages from the configuration: the sums, then the shortfall of burst
  // overhead below WIN_TOL + 4 and the largest of the four terms. The compare
  // comes before the subtraction, so nothing underflows.
  always_ff @(posedge i_clk) begin
    cfg_off_guard_r <= OVH_W'(i_cfg.laser_off) + OVH_W'(i_cfg.guard);
    cfg_bd_off_r <= OVH_W'(i_cfg.laser_on) + OVH_W'(i_cfg.sync_time);
    cfg_need_r <= TOL_W'(i_cfg.win_tol) + TOL_W'(WIN_TOL_MARGIN);
    cfg_tol_pair_r <= {i_cfg.win_tol, 1'b0};
    cfg_reset_clear_r <= OVH_W'(i_cfg.rx_reset_lead) + OVH_W'(i_cfg.win_tol) + OVH_W'(RESET_TAIL_TQ);
    cfg_off_guard_1g_r <= OVH_W'(i_cfg.laser_off_1g) + OVH_W'(i_cfg.guard);
    cfg_bd_off_1g_r <= OVH_W'(i_cfg.laser_on_1g) + OVH_W'(i_cfg.sync_time_1g);
  end

  // A burst can end up to 4/5 TQ past its window end plus WIN_TOL and holds
  // the receiver reset 7 cycles more, 32/5 TQ in all, rounded up to 7. The reset term keeps the
  // next window's pulse from coming due before that hold is over. It always
  // covers the decoder's shortfall too, which is kept as a term of its own so
  // that the decoder's spacing does not rest on the receiver reset rule.
  assign shortfall = (cfg_bd_off_r < OVH_W'(cfg_need_r)) ? OVH_W'(cfg_need_r) - cfg_bd_off_r : '0;
  assign gap_off_reset = (cfg_reset_clear_r > cfg_off_guard_r) ? cfg_reset_clear_r : cfg_off_guard_r;
  assign gap_tol_decode = (shortfall > OVH_W'(cfg_tol_pair_r)) ? shortfall : OVH_W'(cfg_tol_pair_r);

  // The 1G gap has no decoder term, because the 1G path does not use the
  // RS(255,223) decoder and a 10G burst after a 1G window is further from the
  // last 10G burst than G alone would put it.
  assign gap_off_reset_1g = (cfg_reset_clear_r > cfg_off_guard_1g_r) ? cfg_reset_clear_r
      : cfg_off_guard_1g_r;

  always_ff @(posedge i_clk) begin
    gap_r <= (gap_tol_decode > gap_off_reset) ? gap_tol_decode : gap_off_reset;
    bd_off_r <= cfg_bd_off_r;
    gap_1g_r    <= (OVH_W'(cfg_tol_pair_r) > gap_off_reset_1g) ? OVH_W'(cfg_tol_pair_r)
        : gap_off_reset_1g;
    bd_off_1g_r <= cfg_bd_off_1g_r;
  end

  // EARLIEST ARRIVAL AND SPANS
  // Every grant of a group is placed with the RTT of its first one. The
  // second term leaves the burst receiver time to show the window before
  // its receiver reset pulse comes due, whatever GATE_LEAD is. The rate
  // picks the gap and first-arrival offset here, a stage ahead of the
  // placement compare.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) group_rtt_r <= '0;
    else if (s1_valid_r && !s1_flush_r && !s1_join_r) group_rtt_r <= s1_disc_r ? '0 : ram_rtt;
  end

  assign s1_gap = s1_rate_1g_r ? gap_1g_r : gap_r;
  assign s1_bd_off = s1_rate_1g_r ? bd_off_1g_r : bd_off_r;
  assign s1_rtt_read = s1_join_r ? group_rtt_r : ram_rtt;
  assign s1_rtt = s1_disc_r ? '0 : tq_t'(s1_rtt_read);
  assign lead_path = EARLY_W'(i_cfg.gate_lead) + EARLY_W'(s1_rtt[15:0]) + EARLY_W'(DRAIN_TQ);
  assign pulse_path = EARLY_W'(i_cfg.rx_reset_lead) + EARLY_W'(LEAD_TAIL_TQ);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_flush_r <= 1'b0;
      s2_close_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_flush_r <= s1_flush_r;
      s2_close_r <= s1_close_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && !s1_flush_r) begin
      s2_src_r <= s1_src_r;
      s2_disc_r <= s1_disc_r;
      s2_rate_1g_r <= s1_rate_1g_r;
      s2_llid_r <= s1_llid_r;
      s2_len_r <= s1_len_r;
      s2_rtt_r <= s1_rtt;
      s2_earliest_r <= (lead_path > pulse_path) ? i_now.tq + tq_t'(lead_path)
          : i_now.tq + tq_t'(pulse_path);
      s2_span_stop_r <= tq_t'(s1_len_r) + (s1_disc_r ? DISC_SPAN_TQ : '0);
      s2_span_free_r <= tq_t'(s1_len_r) + (s1_disc_r ? DISC_SPAN_TQ : '0) + tq_t'(s1_gap);
      s2_bd_off_r <= tq_t'(s1_bd_off);
    end
  end

  // PLACEMENT
  // next_free is pulled up to now whenever it falls behind. A value left
  // behind for 2^31 TQ would otherwise read as a future time.
  assign s2_place = s2_valid_r && !s2_flush_r;
  assign free_behind = tq_before(next_free_r, s2_earliest_r);
  assign arrival = free_behind ? s2_earliest_r : next_free_r;

  // Each sum is formed from both candidates and picked by the compare, so the
  // adders do not wait for it.
  always_comb begin
    if (free_behind) begin
      arrival_free = s2_earliest_r + s2_span_free_r;
      arrival_bd   = s2_earliest_r + s2_bd_off_r;
      arrival_stop = s2_earliest_r + s2_span_stop_r;
      arrival_onu  = s2_earliest_r - s2_rtt_r;
    end else begin
      arrival_free = next_free_r + s2_span_free_r;
      arrival_bd   = next_free_r + s2_bd_off_r;
      arrival_stop = next_free_r + s2_span_stop_r;
      arrival_onu  = next_free_r - s2_rtt_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_free_r <= '0;
      horizon_r   <= '0;
    end else begin
      if (s2_place) next_free_r <= arrival_free;
      else if (tq_before(next_free_r, i_now.tq)) next_free_r <= i_now.tq;
      horizon_r <= tq_before(next_free_r, i_now.tq) ? '0 : next_free_r - i_now.tq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_flush_r <= 1'b0;
      s3_close_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_flush_r <= s2_flush_r;
      s3_close_r <= s2_close_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_place) begin
      s3_src_r       <= s2_src_r;
      s3_disc_r      <= s2_disc_r;
      s3_rate_1g_r   <= s2_rate_1g_r;
      s3_llid_r      <= s2_llid_r;
      s3_len_r       <= s2_len_r;
      s3_start_r     <= arrival;
      s3_bd_r        <= arrival_bd;
      s3_stop_r      <= arrival_stop;
      s3_onu_start_r <= arrival_onu;
    end
  end

  assign o_horizon = horizon_r;

  // LIST APPEND AND GATE ASSEMBLY
  assign s3_append = s3_valid_r && !s3_flush_r;

  always_comb begin
    s3_entry           = '0;
    s3_entry.start     = s3_start_r;
    s3_entry.bd        = s3_bd_r;
    s3_entry.stop      = s3_stop_r;
    s3_entry.llid      = s3_llid_r;
    s3_entry.disc      = s3_disc_r;
    s3_entry.cancelled = 1'b0;
    s3_entry.rate_1g   = s3_rate_1g_r;
  end

  bat_grant_list u_list (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_append    (s3_append),
      .i_entry     (s3_entry),
      .o_tail_idx  (tail_idx),
      .o_count     (list_count),
      .i_done_valid(i_gate_done_valid),
      .i_done      (i_gate_done),
      .o_win_valid (o_win_valid),
      .o_win       (o_win),
      .i_win_pop   (i_win_pop)
  );

  assign list_popped = i_win_pop && o_win_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_place_valid <= 1'b0;
      o_place       <= '0;
    end else begin
      o_place_valid <= s3_append && s3_src_r == SRC_DISC;
      o_place.disc  <= s3_disc_r;
      o_place.llid  <= s3_llid_r;
      o_place.start <= s3_start_r;
      o_place.stop  <= s3_stop_r;
    end
  end

  // The grants of one group are consecutive list entries, so the GATE keeps
  // only the index of its first one.
  always_comb begin
    gate_nxt = gate_r;
    if (!gate_open_r) begin
      gate_nxt         = '0;
      gate_nxt.disc    = s3_disc_r;
      gate_nxt.llid    = s3_llid_r;
      gate_nxt.win_idx = tail_idx;
      gate_nxt.rate_1g = s3_disc_r && s3_rate_1g_r;
    end
    gate_nxt.grants[gate_nxt.count[1:0]].start = s3_disc_r ? s3_start_r : s3_onu_start_r;
    gate_nxt.grants[gate_nxt.count[1:0]].len = s3_len_r;
    gate_nxt.count = gate_nxt.count + 3'd1;
  end

  assign gate_push = s3_valid_r && s3_close_r;
  assign gate_push_desc = s3_flush_r ? gate_r : gate_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_open_r <= 1'b0;
      gate_r      <= '0;
    end else if (s3_valid_r) begin
      gate_open_r <= !s3_close_r;
      gate_r      <= s3_close_r ? '0 : gate_nxt;
    end
  end

  bat_fifo #(
      .WIDTH(GATE_W),
      .DEPTH(GATE_FIFO_DEPTH)
  ) u_gate_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(gate_push),
      .i_data (gate_push_desc),
      .o_ready(gate_fifo_ready),
      .o_valid(o_gate_valid),
      .o_data (o_gate),
      .i_ready(i_gate_ready),
      .o_level(gate_level)
  );

  assign o_evt = '0;

  // Unicast windows placed, per link
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_link_evt <= '0;
    end else begin
      o_link_evt.valid  <= s3_append && !s3_disc_r;
      o_link_evt.link   <= s3_llid_r;
      o_link_evt.cnt    <= MIB_GRANTS;
      o_link_evt.inc    <= 3'd1;
      o_link_evt.bytes  <= '0;
      o_link_evt.marked <= 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reference for the non-overlap check: the end of the previous window plus
  // its gap, dropped once now passes it.
  tq_t  prev_end_r;
  logic prev_valid_r;
  logic overlap_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      prev_end_r   <= '0;
    end else if (s2_place) begin
      prev_valid_r <= 1'b1;
      prev_end_r   <= arrival + s2_span_free_r;
    end else if (tq_before(prev_end_r, i_now.tq)) begin
      prev_valid_r <= 1'b0;
    end
  end

  assign overlap_ok = !i_rst_n || !s2_place || !prev_valid_r || $signed(arrival - prev_end_r) >= 0;

  // One expression, so that the formal flow can take it as it is
  a_no_overlap_clocked :
  assert property (@(posedge i_clk) overlap_ok);

`ifndef FORMAL
  tq_t now_past;
  logic arrival_after_prev;
  logic arrival_after_now;
  logic next_free_ahead;
  logic [CNT_W:0] list_inflight;
  logic [GCREDIT_W:0] gate_inflight;

  always_ff @(posedge i_clk) now_past <= i_now.tq;

  assign arrival_after_prev = !tq_before(arrival, prev_end_r);
  assign arrival_after_now = !tq_before(arrival, i_now.tq);
  assign next_free_ahead = !tq_before(next_free_r, now_past);

  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_place && prev_valid_r |-> arrival_after_prev)
  else $error("bat_grant: window placed before the previous window's end plus gap");

  a_not_in_past :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_place |-> arrival_after_now)
  else $error("bat_grant: window placed in the past");

  a_next_free_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> next_free_ahead)
  else $error("bat_grant: next_free left behind now");

  assign list_inflight = (CNT_W + 1)'(s1_valid_r && !s1_flush_r) + (CNT_W + 1)'(s2_place)
      + (CNT_W + 1)'(s3_append);
  assign gate_inflight = (GCREDIT_W + 1)'(s1_valid_r && s1_close_r)
      + (GCREDIT_W + 1)'(s2_valid_r && s2_close_r) + (GCREDIT_W + 1)'(gate_push);

  a_list_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CNT_W + 1)'(list_credit_r) + list_inflight + (CNT_W + 1)'(list_count)
      == (CNT_W + 1)'(WIN_LIST_DEPTH))
  else $error("bat_grant: list credit lost");

  a_gate_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (GCREDIT_W + 1)'(gate_credit_r) + gate_inflight + (GCREDIT_W + 1)'(gate_level)
      == (GCREDIT_W + 1)'(GATE_FIFO_DEPTH))
  else $error("bat_grant: GATE FIFO credit lost");

  a_gate_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gate_push |-> gate_fifo_ready)
  else $error("bat_grant: GATE FIFO overflow");

  a_flush_has_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r && s3_flush_r |-> gate_open_r)
  else $error("bat_grant: flush with no open GATE");

  a_group_llid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_append && gate_open_r |-> !s3_disc_r && s3_llid_r == gate_r.llid)
  else $error("bat_grant: grant joined a GATE of another LLID");

  a_group_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gate_push |-> gate_push_desc.count >= 3'd1 && gate_push_desc.count <= 3'(GATE_GRANTS_MAX))
  else $error("bat_grant: GATE with a bad grant count");

  // GROUP HOLD
  // Cycles the open group has been open, counted from 1, and cycles each
  // source has waited behind a group of another source.
  localparam int AGE_W = $clog2(HOLD_HOST + 2);

  logic [AGE_W-1:0] group_age_r;
  logic [AGE_W-1:0] disc_wait_r;
  logic [AGE_W-1:0] dba_wait_r;
  logic [AGE_W-1:0] host_wait_r;
  logic disc_blocked;
  logic dba_blocked;
  logic host_blocked;
  logic hold_ok;

  assign disc_blocked = i_disc_valid && group_open_r && group_src_r != SRC_DISC;
  assign dba_blocked = i_dba_valid && group_open_r && group_src_r != SRC_DBA;
  assign host_blocked = i_host_valid && group_open_r && group_src_r != SRC_HOST;
  assign hold_ok = group_age_r <= AGE_W'(group_src_r == SRC_HOST ? HOLD_HOST : HOLD_PORT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !group_open_r) group_age_r <= AGE_W'(1);
    else if (group_age_r != '1) group_age_r <= group_age_r + 1'b1;

    if (!i_rst_n || !disc_blocked) disc_wait_r <= '0;
    else if (disc_wait_r != '1) disc_wait_r <= disc_wait_r + 1'b1;

    if (!i_rst_n || !dba_blocked) dba_wait_r <= '0;
    else if (dba_wait_r != '1) dba_wait_r <= dba_wait_r + 1'b1;

    if (!i_rst_n || !host_blocked) host_wait_r <= '0;
    else if (host_wait_r != '1) host_wait_r <= host_wait_r + 1'b1;
  end

  a_group_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_open_r |-> hold_ok)
  else $error("bat_grant: GATE group of source %0d open for %0d cycles", group_src_r, group_age_r);

  a_disc_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      disc_blocked |-> disc_wait_r < AGE_W'(HOLD_HOST))
  else $error("bat_grant: discovery request held by a GATE group past its bound");

  a_dba_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dba_blocked |-> dba_wait_r < AGE_W'(HOLD_HOST))
  else $error("bat_grant: allocator request held by a GATE group past its bound");

  a_host_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_blocked |-> host_wait_r < AGE_W'(HOLD_PORT))
  else $error("bat_grant: host request held by a GATE group past its bound");

  a_join_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_open_r && req_valid && req_fits |-> accept)
  else $error("bat_grant: request that joins the open group was not taken");

  a_group_not_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_open_r |-> !i_sweep_busy)
  else $error("bat_grant: GATE group open during the sweep");

  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_open_r |-> gate_credit_r != '0 && list_credit_r >= CNT_W'(GROUP_ROOM) - CNT_W'(group_count_r))
  else $error("bat_grant: open GATE group without its reserved list and FIFO room");

  // SCHEDULE BUSY AND PLACEMENT HOLD
  tq_t pulse_floor_r;

  always_ff @(posedge i_clk) pulse_floor_r <= i_now.tq + tq_t'(pulse_path);

  a_hold_no_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_place_hold |-> !group_open_r)
  else $error("bat_grant: placement hold met an open GATE group");

  a_hold_no_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_place_hold |-> !accept)
  else $error("bat_grant: request taken during the placement hold");

  a_busy_while_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_count != '0 || list_inflight != '0 || o_win_valid |-> o_sched_busy)
  else $error("bat_grant: window in flight or listed while the schedule shows idle");

  a_earliest_after_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_place |-> !tq_before(
      s2_earliest_r, pulse_floor_r
  ))
  else $error("bat_grant: window placed before now + LEAD + 6");

  a_host_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_host_valid && !o_host_ready |=> i_host_valid && $stable(
      i_host_req
  ))
  else $error("bat_grant: host request changed before it was taken");
`endif  // FORMAL
`endif

endmodule
