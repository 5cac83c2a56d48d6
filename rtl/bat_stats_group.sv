// Counter RAMs of one event source: a slow bank and two fast banks.
module bat_stats_group
  import bat_pkg::*;
  import bat_stats_pkg::*;
#(
    parameter int SLOW_FIELDS = 1,
    parameter bit SLOW_OCTETS = 1'b0,
    parameter bit SLOW_TAIL = 1'b0,
    parameter int FAST_FIELDS = 1,
    parameter int SLOW_N = 1,
    localparam int SLOW_W      = SLOW_FIELDS * CNT_W + (SLOW_OCTETS ? OCTET_W : 0)
        + (SLOW_TAIL ? CNT_W : 0),
    localparam int FAST_W = FAST_FIELDS * CNT_W
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    // Fast bank i_phase takes the fast lane this cycle, the other one commands
    input logic i_phase,

    input logic              i_fast_valid,
    input op_t               i_fast_op,
    input logic [SLOW_N-1:0] i_slow_valid,
    input op_t  [SLOW_N-1:0] i_slow_op,

    // Host read and snapshot, each held until its done pulse
    input  logic   i_read_valid,
    input  llid_t  i_read_link,
    input  place_t i_read_place,
    output logic   o_read_done,
    input  logic   i_snap_valid,
    input  llid_t  i_snap_link,
    output logic   o_snap_done,

    input logic  i_clear_valid,
    input llid_t i_clear_link,

    // Answers of the banks to host reads and snapshots
    output logic [BANKS-1:0]               o_read_valid,
    output logic [BANKS-1:0][   CNT_W-1:0] o_read_count,
    output logic [BANKS-1:0]               o_snap_valid,
    output logic [BANKS-1:0][WORD_MAX-1:0] o_snap_word
);

  // SLOW LANES
  logic [SLOW_N-1:0] queue_ready;
  logic [SLOW_N-1:0] queue_valid;
  op_t  [SLOW_N-1:0] queue_op;
  logic [SLOW_N-1:0] queue_pop;

  for (genvar lane = 0; lane < SLOW_N; lane++) begin : g_queue
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(SLOW_DEPTH+1)-1:0] level;
    /* verilator lint_on UNUSEDSIGNAL */

    bat_fifo #(
        .WIDTH($bits(op_t)),
        .DEPTH(SLOW_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_slow_valid[lane]),
        .i_data (i_slow_op[lane]),
        .o_ready(queue_ready[lane]),
        .o_valid(queue_valid[lane]),
        .o_data (queue_op[lane]),
        .i_ready(queue_pop[lane]),
        .o_level(level)
    );
  end

  // COMMAND SLOTS
  // Commands go first on the slow bank and take the fast bank that the fast
  // lane leaves free, so a host read never waits behind events.
  logic [BANKS-1:0] free;
  logic [BANKS-1:0] read_go;
  logic [BANKS-1:0] snap_go;
  logic [BANKS-1:0] read_issued_r;
  logic [BANKS-1:0] snap_issued_r;
  logic [BANKS-1:0] read_seen_r;
  logic [BANKS-1:0] snap_seen_r;
  logic [BANKS-1:0] read_seen;
  logic [BANKS-1:0] snap_seen;

  assign free[B_SLOW] = !i_sweep_busy;
  assign free[B_FAST0] = !i_sweep_busy && i_phase;
  assign free[B_FAST1] = !i_sweep_busy && !i_phase;

  assign read_go = {BANKS{i_read_valid}} & ~read_issued_r & free;
  assign snap_go = {BANKS{i_snap_valid}} & ~snap_issued_r & free & ~read_go;

  assign read_seen = read_seen_r | o_read_valid;
  assign snap_seen = snap_seen_r | o_snap_valid;

  assign o_read_done = i_read_valid && read_seen == '1;
  assign o_snap_done = i_snap_valid && snap_seen == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_issued_r <= '0;
      snap_issued_r <= '0;
      read_seen_r   <= '0;
      snap_seen_r   <= '0;
    end else begin
      if (o_read_done) begin
        read_issued_r <= '0;
        read_seen_r   <= '0;
      end else begin
        read_issued_r <= read_issued_r | read_go;
        read_seen_r   <= read_seen;
      end
      if (o_snap_done) begin
        snap_issued_r <= '0;
        snap_seen_r   <= '0;
      end else begin
        snap_issued_r <= snap_issued_r | snap_go;
        snap_seen_r   <= snap_seen;
      end
    end
  end

  // SLOW BANK SCHEDULE
  // Lanes take turns after a command, starting after the last lane served.
  logic [SLOW_N-1:0] turn_r;  // one-hot, the lane served first
  logic [SLOW_N-1:0] pick;
  logic slow_go;
  op_t slow_op;

  always_comb begin
    pick = '0;
    for (int step = SLOW_N - 1; step >= 0; step--) begin
      for (int lane = 0; lane < SLOW_N; lane++) begin
        if (turn_r[(lane+SLOW_N-step)%SLOW_N] && queue_valid[lane]) begin
          pick = '0;
          pick[lane] = 1'b1;
        end
      end
    end
    slow_go = pick != '0 && free[B_SLOW] && !read_go[B_SLOW] && !snap_go[B_SLOW];
  end

  always_comb begin
    slow_op = '0;
    for (int lane = 0; lane < SLOW_N; lane++) begin
      if (pick[lane]) slow_op = queue_op[lane];
    end
  end

  assign queue_pop = slow_go ? pick : '0;

  // The lane after the one served goes first next time
  if (SLOW_N > 1) begin : g_turn
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) turn_r <= SLOW_N'(1);
      else if (slow_go) turn_r <= {pick[SLOW_N-2:0], pick[SLOW_N-1]};
    end
  end else begin : g_one_lane
    assign turn_r = 1'b1;
  end

  // BANK OPERATIONS
  logic [BANKS-1:0] op_valid;
  op_t  [BANKS-1:0] op;

  always_comb begin
    op_t command;
    for (int b = 0; b < BANKS; b++) begin
      command      = '0;
      command.kind = read_go[b] ? OP_READ : OP_SNAP;
      command.link = read_go[b] ? i_read_link : i_snap_link;
      op_valid[b]  = read_go[b] || snap_go[b];
      op[b]        = command;
    end
    if (slow_go) begin
      op_valid[B_SLOW] = 1'b1;
      op[B_SLOW]       = slow_op;
    end
    if (i_fast_valid) begin
      op_valid[i_phase?B_FAST1 : B_FAST0] = 1'b1;
      op[i_phase?B_FAST1 : B_FAST0]       = i_fast_op;
    end
  end

  // BANKS
  logic [SLOW_W-1:0] slow_word;
  logic [FAST_W-1:0] fast0_word;
  logic [FAST_W-1:0] fast1_word;

  bat_stats_bank #(
      .FIELDS(SLOW_FIELDS),
      .OCTETS(SLOW_OCTETS),
      .TAIL  (SLOW_TAIL)
  ) u_slow (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_busy (i_sweep_busy),
      .i_sweep_addr (i_sweep_addr),
      .i_op_valid   (op_valid[B_SLOW]),
      .i_op         (op[B_SLOW]),
      .i_read_place (i_read_place),
      .i_clear_valid(i_clear_valid),
      .i_clear_link (i_clear_link),
      .o_read_valid (o_read_valid[B_SLOW]),
      .o_read_count (o_read_count[B_SLOW]),
      .o_snap_valid (o_snap_valid[B_SLOW]),
      .o_snap_word  (slow_word)
  );

  bat_stats_bank #(
      .FIELDS(FAST_FIELDS),
      .OCTETS(1'b0)
  ) u_fast0 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_busy (i_sweep_busy),
      .i_sweep_addr (i_sweep_addr),
      .i_op_valid   (op_valid[B_FAST0]),
      .i_op         (op[B_FAST0]),
      .i_read_place (i_read_place),
      .i_clear_valid(i_clear_valid),
      .i_clear_link (i_clear_link),
      .o_read_valid (o_read_valid[B_FAST0]),
      .o_read_count (o_read_count[B_FAST0]),
      .o_snap_valid (o_snap_valid[B_FAST0]),
      .o_snap_word  (fast0_word)
  );

  bat_stats_bank #(
      .FIELDS(FAST_FIELDS),
      .OCTETS(1'b0)
  ) u_fast1 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_busy (i_sweep_busy),
      .i_sweep_addr (i_sweep_addr),
      .i_op_valid   (op_valid[B_FAST1]),
      .i_op         (op[B_FAST1]),
      .i_read_place (i_read_place),
      .i_clear_valid(i_clear_valid),
      .i_clear_link (i_clear_link),
      .o_read_valid (o_read_valid[B_FAST1]),
      .o_read_count (o_read_count[B_FAST1]),
      .o_snap_valid (o_snap_valid[B_FAST1]),
      .o_snap_word  (fast1_word)
  );

  always_comb begin
    o_snap_word = '0;
    o_snap_word[B_SLOW][SLOW_W-1:0] = slow_word;
    o_snap_word[B_FAST0][FAST_W-1:0] = fast0_word;
    o_snap_word[B_FAST1][FAST_W-1:0] = fast1_word;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_slow_valid & ~queue_ready) == '0)
  else $error("bat_stats_group: slow lane queue overflow, an event is lost");

  a_fast_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fast_valid |-> !(i_phase ? read_go[B_FAST1] || snap_go[B_FAST1]
      : read_go[B_FAST0] || snap_go[B_FAST0]))
  else $error("bat_stats_group: command on the fast bank of the fast lane");

  a_no_event_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sweep_busy |-> !i_fast_valid && i_slow_valid == '0)
  else $error("bat_stats_group: event during the sweep");

  // A host read finishes within four cycles of reaching the group
  logic [3:0] read_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_read_valid || o_read_done) read_age_r <= '0;
    else if (read_age_r != '1) read_age_r <= read_age_r + 1'b1;
  end

  a_read_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_age_r <= 4'd3)
  else $error("bat_stats_group: host read took more than four cycles");
`endif

endmodule
