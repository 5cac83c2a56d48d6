// Allocator excess: shared rounds and the greedy remainder over the served list.
module bat_dba_excess
  import bat_pkg::*;
  import bat_dba_pkg::*;
#(
    parameter int GRANT_DEPTH = 8  // grant queue of bat_dba_issue
) (
    input logic i_clk,
    input logic i_rst_n,

    // Served list from the scan
    input logic    i_pass_start,
    input logic    i_add_valid,
    input served_t i_add,

    input logic                     i_start,
    input scan_result_t             i_result,
    input logic         [CAP_W-1:0] i_og,
    input logic         [CAP_W-1:0] i_og_1g,

    // Final grants in rotation order
    output logic                                   o_grant_valid,
    output dba_grant_t                             o_grant,
    output logic                                   o_grant_rate_1g,
    input  logic       [$clog2(GRANT_DEPTH+1)-1:0] i_grant_level,

    output logic o_done
);

  localparam int ROUNDS = 4;
  localparam int ROUND_W = $clog2(ROUNDS + 1);
  localparam int SHIFT_W = $clog2(COUNT_W + 1);
  localparam int LEVEL_W = $clog2(GRANT_DEPTH + 1);
  localparam int INFLIGHT_W = LEVEL_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_ROUND,
    ST_ROUND_WAIT,
    ST_GREEDY,
    ST_GREEDY_WAIT
  } state_e;

  // ceil(log2 n) for n of 1 to 256
  function automatic logic [SHIFT_W-1:0] ceil_log2(input logic [COUNT_W-1:0] n);
    logic [COUNT_W-1:0] below;
    logic [SHIFT_W-1:0] bits;
    below = n - 1'b1;
    bits  = '0;
    for (int i = 0; i < COUNT_W; i++) if (below[i]) bits = SHIFT_W'(i + 1);
    return bits;
  endfunction

  state_e state_r;
  logic [ROUND_W-1:0] round_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] needy_r;
  logic [COUNT_W-1:0] needy_next_r;
  logic [CAP_W-1:0] left_r;
  logic [CAP_W-1:0] share;
  logic [CAP_W-1:0] share_r;
  logic [COUNT_W-1:0] rd_idx_r;
  logic rd_last;
  logic rd_en;
  logic round_stop;

  // LIST TABLE
  logic [COUNT_W-1:0] add_idx_r;
  logic wr_en;
  logic [COUNT_W-2:0] wr_addr;
  served_t wr_entry;
  served_t rd_entry;

  logic r3_valid_r;
  logic [COUNT_W-2:0] r3_idx_r;
  served_t r3_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_idx_r <= '0;
    end else if (i_pass_start) begin
      add_idx_r <= '0;
    end else if (i_add_valid) begin
      add_idx_r <= add_idx_r + 1'b1;
    end
  end

  always_comb begin
    wr_en    = i_rst_n && i_add_valid;
    wr_addr  = add_idx_r[COUNT_W-2:0];
    wr_entry = i_add;
    if (i_rst_n && r3_valid_r) begin
      wr_en    = 1'b1;
      wr_addr  = r3_idx_r;
      wr_entry = r3_entry;
    end
  end

  bat_ram_2p #(
      .DEPTH(LLID_N),
      .WIDTH($bits(served_t))
  ) u_list_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_entry),
      .i_rd_en  (i_rst_n && rd_en),
      .i_rd_addr(rd_idx_r[COUNT_W-2:0]),
      .o_rd_data(rd_entry)
  );

  // CONTROL
  logic [INFLIGHT_W-1:0] inflight;
  logic room;
  logic rd_valid_r;
  logic g1_valid_r;
  logic g2_valid_r;
  logic r1_valid_r;
  logic r2_valid_r;
  logic round_drained;
  logic greedy_drained;

  assign share = left_r >> ceil_log2(needy_r);
  assign round_stop = round_r == ROUND_W'(ROUNDS) || needy_r == '0 || share == '0;
  assign rd_last = rd_idx_r == count_r - 1'b1;

  // A read is issued only when the grant queue has room for it and for every
  // grant still in the pipeline.
  assign inflight = INFLIGHT_W'(i_grant_level) + INFLIGHT_W'(rd_valid_r) + INFLIGHT_W'(g1_valid_r)
      + INFLIGHT_W'(g2_valid_r);
  assign room = inflight < INFLIGHT_W'(GRANT_DEPTH);
  assign rd_en = state_r == ST_ROUND || (state_r == ST_GREEDY && room);
  assign round_drained = !r1_valid_r && !r2_valid_r && !r3_valid_r;
  assign greedy_drained = !rd_valid_r && !g1_valid_r && !g2_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      round_r      <= '0;
      count_r      <= '0;
      needy_r      <= '0;
      share_r      <= '0;
      rd_idx_r     <= '0;
      needy_next_r <= '0;
      o_done       <= 1'b0;
    end else begin
      o_done <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_SETUP;
            round_r <= '0;
            count_r <= i_result.served;
            needy_r <= i_result.needy;
          end
        end
        ST_SETUP: begin
          rd_idx_r     <= '0;
          needy_next_r <= '0;
          share_r      <= share;
          if (!round_stop) begin
            state_r <= ST_ROUND;
            round_r <= round_r + 1'b1;
          end else if (count_r == '0) begin
            state_r <= ST_IDLE;
            o_done  <= 1'b1;
          end else begin
            state_r <= ST_GREEDY;
          end
        end
        ST_ROUND: begin
          rd_idx_r <= rd_idx_r + 1'b1;
          if (rd_last) state_r <= ST_ROUND_WAIT;
        end
        ST_ROUND_WAIT: begin
          if (round_drained) begin
            state_r <= ST_SETUP;
            needy_r <= needy_next_r;
          end
        end
        ST_GREEDY: begin
          if (room) begin
            rd_idx_r <= rd_idx_r + 1'b1;
            if (rd_last) state_r <= ST_GREEDY_WAIT;
          end
        end
        ST_GREEDY_WAIT: begin
          if (greedy_drained) begin
            state_r <= ST_IDLE;
            o_done  <= 1'b1;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
      if (r3_valid_r && r3_entry.unmet != '0) needy_next_r <= needy_next_r + 1'b1;
    end
  end

  // ROUND PIPELINE
  // Each LLID takes min(unmet, share) and the capacity left shrinks by it. The
  // unmet excess is compared on the entry as read, and the share picked and
  // added one stage later each.
  logic [COUNT_W-2:0] r1_idx_r;
  logic signed [FOOT_W:0] r1_rest;
  logic [COUNT_W-2:0] r2_idx_r;
  served_t r2_entry_r;
  logic r2_short_r;
  logic [CAP_W-1:0] r2_give;
  served_t r3_entry_r;
  logic [CAP_W-1:0] r3_give_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
      r3_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= state_r == ST_ROUND;
      r2_valid_r <= r1_valid_r;
      r3_valid_r <= r2_valid_r;
    end
  end

  assign r1_rest = (FOOT_W + 1)'(rd_entry.unmet) - (FOOT_W + 1)'(share_r);
  assign r2_give = r2_short_r ? r2_entry_r.unmet[CAP_W-1:0] : share_r;

  always_ff @(posedge i_clk) begin
    r1_idx_r   <= rd_idx_r[COUNT_W-2:0];
    r2_idx_r   <= r1_idx_r;
    r2_entry_r <= rd_entry;
    r2_short_r <= r1_rest < 0;
    r3_idx_r   <= r2_idx_r;
    r3_entry_r <= r2_entry_r;
    r3_give_r  <= r2_give;
  end

  always_comb begin
    r3_entry       = r3_entry_r;
    r3_entry.foot  = r3_entry_r.foot + r3_give_r;
    r3_entry.unmet = r3_entry_r.unmet - FOOT_W'(r3_give_r);
  end

  // GREEDY PIPELINE
  // In rotation order each LLID takes up to its unmet excess of what is left.
  llid_t g1_llid_r;
  logic g1_rate_1g_r;
  logic [CAP_W-1:0] g1_og;
  logic [CAP_W-1:0] g1_foot_r;
  logic [FOOT_W-1:0] g1_unmet_r;
  logic signed [FOOT_W:0] g1_rest;
  llid_t g2_llid_r;
  logic g2_rate_1g_r;
  logic [CAP_W-1:0] g2_give_r;
  logic [CAP_W-1:0] g2_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      g1_valid_r <= 1'b0;
      g2_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= state_r == ST_GREEDY && room;
      g1_valid_r <= rd_valid_r;
      g2_valid_r <= g1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    g1_llid_r    <= rd_entry.llid;
    g1_rate_1g_r <= rd_entry.rate_1g;
    g1_foot_r    <= rd_entry.foot;
    g1_unmet_r <= rd_entry.unmet;
  end

  assign g1_rest = (FOOT_W + 1)'(left_r) - (FOOT_W + 1)'(g1_unmet_r);
  assign g1_og   = g1_rate_1g_r ? i_og_1g : i_og;

  always_ff @(posedge i_clk) begin
    g2_llid_r    <= g1_llid_r;
    g2_rate_1g_r <= g1_rate_1g_r;
    g2_give_r    <= g1_rest < 0 ? left_r : g1_unmet_r[CAP_W-1:0];
    g2_base_r    <= g1_foot_r - g1_og;
  end

  assign o_grant_valid = g2_valid_r;
  assign o_grant.llid = g2_llid_r;
  assign o_grant.len = g2_base_r + g2_give_r;
  assign o_grant_rate_1g = g2_rate_1g_r;

  // CAPACITY LEFT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else if (state_r == ST_IDLE && i_start) begin
      left_r <= i_result.left;
    end else if (r3_valid_r) begin
      left_r <= left_r - r3_give_r;
    end else if (g1_valid_r) begin
      left_r <= g1_rest < 0 ? '0 : g1_rest[CAP_W-1:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE)
  else $error("bat_dba_excess: scan result while the excess phase runs");

  a_round_within_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r3_valid_r |-> r3_give_r <= left_r)
  else $error("bat_dba_excess: round share past the capacity left");

  a_share_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_SETUP && !round_stop |-> 32'(share) * 32'(needy_r) <= 32'(left_r))
  else $error("bat_dba_excess: round shares past the capacity left");

  a_give_within_unmet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r3_valid_r |-> FOOT_W'(r3_give_r) <= r3_entry_r.unmet)
  else $error("bat_dba_excess: share past the unmet excess");

  a_no_append_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_add_valid && r3_valid_r))
  else $error("bat_dba_excess: list append during a round");

  a_list_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) add_idx_r <= COUNT_W'(LLID_N))
  else $error("bat_dba_excess: served list past 256 entries");

  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid |-> i_grant_level < LEVEL_W'(GRANT_DEPTH))
  else $error("bat_dba_excess: grant offered to a full queue");

  a_foot_above_og :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) g1_valid_r |-> g1_foot_r > g1_og)
  else $error("bat_dba_excess: footprint not above the laser-off time plus GUARD of its rate");
`endif

endmodule
