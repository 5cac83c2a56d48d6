// Per-link MIB counters in RAM, snapshot and clear, and the port counters.
module bat_stats
  import bat_pkg::*;
  import bat_stats_pkg::*;
#(
    parameter  bit US1G_EN   = 1'b0,
    localparam int COUNTS_1G = 5
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    // Port counters
    input  evt_vec_t                         i_evt,
    input  logic       [          1:0]       i_code_count,
    input  logic       [          4:0]       i_sym_corr,
    input  logic                             i_cnt_clear,
    output logic       [     EV_N-1:0][31:0] o_counts,
    output logic       [         31:0]       o_sym_count,
    input  evt1g_vec_t                       i_evt1g,
    input  logic       [          1:0]       i_code_err,
    input  logic       [          2:0]       i_fec1g_evt,
    input  logic       [          3:0]       i_sym1g,
    output logic       [COUNTS_1G-1:0][31:0] o_counts_1g,

    // Per-link events of the units
    input link_evt_t [  DS_LANES-1:0] i_ds_link,
    input link_evt_t [  US_LANES-1:0] i_us_link,
    input link_evt_t [SYNC_LANES-1:0] i_sync_link,
    input link_evt_t                  i_grant_link,

    // STATS_CMD, STATS_STATUS and SNAP
    input  logic                            i_cmd_valid,
    input  stats_cmd_t                      i_cmd,
    output stats_status_t                   o_status,
    output logic          [MIB_N-1:0][31:0] o_snap,

    // MIB window, held until acknowledged
    input  logic               i_host_valid,
    input  stats_host_t        i_host,
    output logic               o_host_ack,
    output logic        [31:0] o_host_rdata
);

  // Without the 1G path its lane is left out and the US slow word has no tail
  localparam int US_SLOW_LANES = US1G_EN ? US_SLOW_N : US_SLOW_N - 1;

  // PORT COUNTERS
  bat_stats_port #(
      .US1G_EN(US1G_EN)
  ) u_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_evt       (i_evt),
      .i_code_count(i_code_count),
      .i_sym_corr  (i_sym_corr),
      .i_clear     (i_cnt_clear),
      .o_counts    (o_counts),
      .o_sym_count (o_sym_count),
      .i_evt1g     (i_evt1g),
      .i_code_err  (i_code_err),
      .i_fec1g_evt (i_fec1g_evt),
      .i_sym1g     (i_sym1g),
      .o_counts_1g (o_counts_1g)
  );

  // EVENT INPUT
  // Events are registered once, and those of the sweep are not counted.
  link_evt_t [DS_LANES-1:0] ds_r;
  link_evt_t [US_LANES-1:0] us_r;
  link_evt_t [SYNC_LANES-1:0] sync_r;
  link_evt_t grant_r;
  logic phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_r    <= '0;
      us_r    <= '0;
      sync_r  <= '0;
      grant_r <= '0;
      phase_r <= 1'b0;
    end else begin
      ds_r    <= i_ds_link;
      us_r    <= i_us_link;
      sync_r  <= i_sync_link;
      grant_r <= i_grant_link;
      for (int lane = 0; lane < DS_LANES; lane++) begin
        ds_r[lane].valid <= i_ds_link[lane].valid && !i_sweep_busy;
      end
      for (int lane = 0; lane < US_LANES; lane++) begin
        us_r[lane].valid <= i_us_link[lane].valid && !i_sweep_busy;
      end
      for (int lane = 0; lane < SYNC_LANES; lane++) begin
        sync_r[lane].valid <= i_sync_link[lane].valid && !i_sweep_busy;
      end
      grant_r.valid <= i_grant_link.valid && !i_sweep_busy;
      phase_r <= !phase_r;
    end
  end

  // COMMANDS
  logic snap_active_r;
  llid_t snap_link_r;
  logic [GROUPS-1:0] snap_group_done_r;
  logic [GROUPS-1:0] snap_group_done;
  logic snap_finish;
  logic clear_active_r;
  llid_t clear_ptr_r;
  logic busy;

  assign busy = snap_active_r || clear_active_r;
  assign snap_finish = snap_active_r && (snap_group_done_r | snap_group_done) == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_active_r     <= 1'b0;
      snap_link_r       <= '0;
      snap_group_done_r <= '0;
      clear_active_r    <= 1'b0;
      clear_ptr_r       <= '0;
    end else begin
      if (i_cmd_valid && !busy && i_cmd.clear_all) begin
        clear_active_r <= 1'b1;
        clear_ptr_r    <= '0;
      end else if (clear_active_r) begin
        clear_ptr_r <= clear_ptr_r + 1'b1;
        if (clear_ptr_r == llid_t'(LLID_N - 1)) clear_active_r <= 1'b0;
      end

      if (i_cmd_valid && !busy && !i_cmd.clear_all && i_cmd.snapshot) begin
        snap_active_r     <= 1'b1;
        snap_link_r       <= i_cmd.link;
        snap_group_done_r <= '0;
      end else if (snap_finish) begin
        snap_active_r <= 1'b0;
      end else begin
        snap_group_done_r <= snap_group_done_r | snap_group_done;
      end
    end
  end

  assign o_status = '{snap_link: snap_link_r, busy: busy};

  // HOST READ
  // Only the group and the bank kind of the counter matter here
  /* verilator lint_off UNUSEDSIGNAL */
  place_t host_place;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_live;
  logic [GROUPS-1:0] read_done;
  logic read_finish;
  logic ack_r;
  logic [31:0] acc_r;
  logic [31:0] acc;
  logic [31:0] part_fast;
  logic [31:0] part_slow;
  logic [31:0] rdata_r;

  // A new request may follow the answer at once, when the window engine
  // passes on a request that waited for an abandoned one.
  assign host_place  = mib_place(i_host.cnt);
  assign read_live   = i_host_valid && !ack_r;
  assign read_finish = read_live && (!host_place.valid || read_done != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r   <= 1'b0;
      acc_r   <= '0;
      rdata_r <= '0;
    end else begin
      ack_r <= read_finish;
      acc_r <= read_finish ? '0 : acc;
      if (read_finish) rdata_r <= acc;
    end
  end

  assign o_host_ack   = ack_r;
  assign o_host_rdata = ack_r ? rdata_r : '0;

  // GROUPS
  logic [GROUPS-1:0] fast_valid;
  op_t [GROUPS-1:0] fast_op;
  logic [GROUPS-1:0][BANKS-1:0] read_valid_bank;
  logic [GROUPS-1:0][BANKS-1:0][CNT_W-1:0] read_count;
  logic [GROUPS-1:0][BANKS-1:0] snap_valid_bank;
  logic [GROUPS-1:0][BANKS-1:0][WORD_MAX-1:0] snap_word;

  assign fast_valid[G_DS]  = ds_r[DS_LANE_INGRESS].valid;
  assign fast_op[G_DS]     = event_op(ds_r[DS_LANE_INGRESS]);
  assign fast_valid[G_US]  = us_r[US_LANE_CODE].valid;
  assign fast_op[G_US]     = event_op(us_r[US_LANE_CODE]);
  assign fast_valid[G_CTL] = grant_r.valid;
  assign fast_op[G_CTL]    = event_op(grant_r);

  logic [DS_SLOW_N-1:0] ds_slow_valid;
  op_t [DS_SLOW_N-1:0] ds_slow_op;
  logic [US_SLOW_LANES-1:0] us_slow_valid;
  op_t [US_SLOW_LANES-1:0] us_slow_op;
  logic [CTL_SLOW_N-1:0] ctl_slow_valid;
  op_t [CTL_SLOW_N-1:0] ctl_slow_op;

  assign ds_slow_valid[0] = ds_r[DS_LANE_SENT].valid;
  assign ds_slow_op[0] = event_op(ds_r[DS_LANE_SENT]);
  assign us_slow_valid[0] = us_r[US_LANE_OUTCOME].valid;
  assign us_slow_op[0] = event_op(us_r[US_LANE_OUTCOME]);
  assign us_slow_valid[1] = us_r[US_LANE_DELIVER].valid;
  assign us_slow_op[1] = event_op(us_r[US_LANE_DELIVER]);

  if (US1G_EN) begin : g_lane_1g
    assign us_slow_valid[2] = us_r[US_LANE_1G].valid;
    assign us_slow_op[2] = event_op_1g(us_r[US_LANE_1G]);
  end

  for (genvar lane = 0; lane < CTL_SLOW_N; lane++) begin : g_sync_lane
    assign ctl_slow_valid[lane] = sync_r[lane].valid;
    assign ctl_slow_op[lane] = event_op(sync_r[lane]);
  end

  logic [GROUPS-1:0] read_valid;
  logic [GROUPS-1:0] snap_valid;

  for (genvar g = 0; g < GROUPS; g++) begin : g_command
    assign read_valid[g] = read_live && host_place.valid && int'(host_place.group) == g;
    assign snap_valid[g] = snap_active_r && !snap_group_done_r[g];
  end

  bat_stats_group #(
      .SLOW_FIELDS(DS_SLOW_FIELDS),
      .SLOW_OCTETS(1'b1),
      .FAST_FIELDS(DS_FAST_FIELDS),
      .SLOW_N     (DS_SLOW_N)
  ) u_ds (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_busy (i_sweep_busy),
      .i_sweep_addr (i_sweep_addr),
      .i_phase      (phase_r),
      .i_fast_valid (fast_valid[G_DS]),
      .i_fast_op    (fast_op[G_DS]),
      .i_slow_valid (ds_slow_valid),
      .i_slow_op    (ds_slow_op),
      .i_read_valid (read_valid[G_DS]),
      .i_read_link  (i_host.link),
      .i_read_place (host_place),
      .o_read_done  (read_done[G_DS]),
      .i_snap_valid (snap_valid[G_DS]),
      .i_snap_link  (snap_link_r),
      .o_snap_done  (snap_group_done[G_DS]),
      .i_clear_valid(clear_active_r),
      .i_clear_link (clear_ptr_r),
      .o_read_valid (read_valid_bank[G_DS]),
      .o_read_count (read_count[G_DS]),
      .o_snap_valid (snap_valid_bank[G_DS]),
      .o_snap_word  (snap_word[G_DS])
  );

  bat_stats_group #(
      .SLOW_FIELDS(US_SLOW_FIELDS),
      .SLOW_OCTETS(1'b1),
      .SLOW_TAIL  (US1G_EN),
      .FAST_FIELDS(US_FAST_FIELDS),
      .SLOW_N     (US_SLOW_LANES)
  ) u_us (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_busy (i_sweep_busy),
      .i_sweep_addr (i_sweep_addr),
      .i_phase      (phase_r),
      .i_fast_valid (fast_valid[G_US]),
      .i_fast_op    (fast_op[G_US]),
      .i_slow_valid (us_slow_valid),
      .i_slow_op    (us_slow_op),
      .i_read_valid (read_valid[G_US]),
      .i_read_link  (i_host.link),
      .i_read_place (host_place),
      .o_read_done  (read_done[G_US]),
      .i_snap_valid (snap_valid[G_US]),
      .i_snap_link  (snap_link_r),
      .o_snap_done  (snap_group_done[G_US]),
      .i_clear_valid(clear_active_r),
      .i_clear_link (clear_ptr_r),
      .o_read_valid (read_valid_bank[G_US]),
      .o_read_count (read_count[G_US]),
      .o_snap_valid (snap_valid_bank[G_US]),
      .o_snap_word  (snap_word[G_US])
  );

  bat_stats_group #(
      .SLOW_FIELDS(CTL_SLOW_FIELDS),
      .SLOW_OCTETS(1'b0),
      .FAST_FIELDS(CTL_FAST_FIELDS),
      .SLOW_N     (CTL_SLOW_N)
  ) u_ctl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_busy (i_sweep_busy),
      .i_sweep_addr (i_sweep_addr),
      .i_phase      (phase_r),
      .i_fast_valid (fast_valid[G_CTL]),
      .i_fast_op    (fast_op[G_CTL]),
      .i_slow_valid (ctl_slow_valid),
      .i_slow_op    (ctl_slow_op),
      .i_read_valid (read_valid[G_CTL]),
      .i_read_link  (i_host.link),
      .i_read_place (host_place),
      .o_read_done  (read_done[G_CTL]),
      .i_snap_valid (snap_valid[G_CTL]),
      .i_snap_link  (snap_link_r),
      .o_snap_done  (snap_group_done[G_CTL]),
      .i_clear_valid(clear_active_r),
      .i_clear_link (clear_ptr_r),
      .o_read_valid (read_valid_bank[G_CTL]),
      .o_read_count (read_count[G_CTL]),
      .o_snap_valid (snap_valid_bank[G_CTL]),
      .o_snap_word  (snap_word[G_CTL])
  );

  // BANK ANSWERS
  // A count is the sum of its parts in the banks of its group. The two fast
  // banks of a group answer in different cycles, so at most one fast and one
  // slow part come back in a cycle. Each kind is merged by OR, and the slow
  // part is only a count of its own for the 1G share of US_CODE_DROP.
  always_comb begin
    part_fast = '0;
    part_slow = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (read_valid_bank[g][B_SLOW] && (!host_place.fast || (US1G_EN && host_place.tail))) begin
        part_slow = part_slow | read_count[g][B_SLOW];
      end
      for (int b = B_FAST0; b <= B_FAST1; b++) begin
        if (read_valid_bank[g][b] && host_place.fast) part_fast = part_fast | read_count[g][b];
      end
    end
    acc = acc_r + part_fast + part_slow;
  end

  logic [MIB_N-1:0][31:0] snap_r;
  logic [MIB_N-1:0][31:0] snap_fast;
  logic [MIB_N-1:0][31:0] snap_slow;
  logic [MIB_N-1:0][31:0] snap_add;

  // A fast and a slow part of US_CODE_DROP can come back in one cycle, and
  // only that counter needs the adder.
  always_comb begin
    for (int k = 0; k < MIB_N; k++) begin
      snap_fast[k] = '0;
      snap_slow[k] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        for (int b = 0; b < BANKS; b++) begin
          if (snap_valid_bank[g][b] && b == B_SLOW) begin
            snap_slow[k] = snap_slow[k] | bank_count(g, 1'b0, snap_word[g][b], 5'(k));
          end else if (snap_valid_bank[g][b]) begin
            snap_fast[k] = snap_fast[k] | bank_count(g, 1'b1, snap_word[g][b], 5'(k));
          end
        end
      end
      snap_add[k] = mib_place(5'(k)).tail ? snap_fast[k] + snap_slow[k] :
          snap_fast[k] | snap_slow[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r <= '0;
    end else if (i_cmd_valid && !busy && !i_cmd.clear_all && i_cmd.snapshot) begin
      snap_r <= '0;
    end else begin
      for (int k = 0; k < MIB_N; k++) snap_r[k] <= snap_r[k] + snap_add[k];
    end
  end

  assign o_snap = snap_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> !busy)
  else $error("bat_stats: command while one is in progress");

  a_host_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_host_valid && !ack_r |-> ##[0:4] o_host_ack)
  else $error("bat_stats: MIB read not answered within four cycles");

  a_host_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_host_valid && !o_host_ack |=> i_host_valid && $stable(
      i_host
  ))
  else $error("bat_stats: MIB request changed before its answer");

  a_no_host_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_busy |-> !i_host_valid)
  else $error("bat_stats: MIB read during the sweep");

  a_snap_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      snap_active_r
  ) && !i_sweep_busy |-> ##[1:12] !snap_active_r)
  else $error("bat_stats: snapshot took more than twelve cycles");

  // Two parts of one fast counter never come back in the same cycle, so the
  // merge by OR is a sum.
  for (genvar g = 0; g < GROUPS; g++) begin : g_fast_parts
    a_fast_parts_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(read_valid_bank[g][B_FAST0] && read_valid_bank[g][B_FAST1])
        && !(snap_valid_bank[g][B_FAST0] && snap_valid_bank[g][B_FAST1]))
    else $error("bat_stats: both fast banks answered in one cycle");
  end
`endif

endmodule
