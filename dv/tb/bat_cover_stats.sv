// Cover points of the test plan for the per-link statistics, in the builds that contain them.

module bat_cover_stats_bank
  import bat_pkg::*;
  import bat_stats_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_op_valid,
    input op_t   i_op,
    input logic  i_clear_valid,
    input llid_t i_clear_link
);

  localparam int AHEAD = 3;  // operations covered by forwarding

  // Operations of the last three cycles, the newest first
  logic [AHEAD-1:0] past_valid;
  op_t past_op[AHEAD];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[AHEAD-2:0], i_op_valid};
      past_op[0] <= i_op;
      for (int k = 1; k < AHEAD; k++) past_op[k] <= past_op[k-1];
    end
  end

  int   nearest;  // distance of the nearest write ahead to the same link, 0 for none
  logic snap_meets_event;
  logic clear_meets_event;

  always_comb begin
    nearest = 0;
    snap_meets_event = 1'b0;
    clear_meets_event = i_clear_valid && i_op_valid && i_op.kind == OP_EVENT && i_op.link == i_clear_link;
    for (int k = AHEAD - 1; k >= 0; k--) begin
      if (past_valid[k] && past_op[k].link == i_op.link && past_op[k].kind != OP_READ)
        nearest = k + 1;
      if (past_valid[k] && past_op[k].link == i_op.link && i_op_valid
          && ((past_op[k].kind == OP_SNAP && i_op.kind == OP_EVENT)
          || (past_op[k].kind == OP_EVENT && i_op.kind == OP_SNAP)))
        snap_meets_event = 1'b1;
      if (i_clear_valid && past_valid[k] && past_op[k].kind == OP_EVENT && past_op[k].link == i_clear_link)
        clear_meets_event = 1'b1;
    end
    if (!i_op_valid) nearest = 0;
  end

  // FORWARDING
  c_stats_forward_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nearest == 1);

  c_stats_forward_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nearest == 2);

  c_stats_forward_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nearest == 3);

  // COMMANDS MEETING EVENTS
  // A snapshot and an event of one link within the forwarding distance
  c_stats_snap_meets_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) snap_meets_event);

  // CLEAR_ALL reaches a link while an event of that link is in the pipeline
  c_stats_clear_meets_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) clear_meets_event);

endmodule

module bat_cover_stats_group
  import bat_pkg::*;
  import bat_stats_pkg::*;
#(
    parameter int SLOW_N = 1
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [SLOW_N-1:0] i_slow_valid,
    input logic [SLOW_N-1:0] queue_pop
);

  localparam int HIGH_WATER = 2;  // most entries an event finds in a slow queue

  // Levels of the slow queues, mirrored from their pushes and pops
  int level[SLOW_N];
  logic at_high_water;

  always @(posedge i_clk) begin
    for (int lane = 0; lane < SLOW_N; lane++) begin
      if (!i_rst_n) level[lane] <= 0;
      else level[lane] <= level[lane] + int'(i_slow_valid[lane]) - int'(queue_pop[lane]);
    end
  end

  always_comb begin
    at_high_water = 1'b0;
    for (int lane = 0; lane < SLOW_N; lane++) begin
      if (i_slow_valid[lane] && level[lane] == HIGH_WATER) at_high_water = 1'b1;
    end
  end

  c_stats_queue_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) at_high_water);

endmodule

// BINDS
bind bat_stats_bank bat_cover_stats_bank u_cover_stats_bank (.*);
bind bat_stats_group bat_cover_stats_group #(.SLOW_N(SLOW_N)) u_cover_stats_group (.*);
