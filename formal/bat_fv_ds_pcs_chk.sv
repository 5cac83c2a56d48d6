// FEC buffer occupancy and line schedule of the PCS against the codeword arithmetic.
module bat_fv_ds_pcs_chk
  import bat_pkg::*;
#(
    parameter bit ASSUME_SIDE = 1'b0  // formal only: take the sideband rule as given
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_sweep_busy,
    input xgmii_blk_t [SLOTS-1:0] i_xgmii,
    input ds_side_t   [SLOTS-1:0] i_side,

    // PCS state
    input logic       e_live_r,
    input logic       c_live_r,
    input logic       s_live_r,
    input logic       r_live_r,
    input logic [1:0] e_idle_r,
    input logic [4:0] pos_r,
    input logic [6:0] deficit_r,
    input logic [4:0] line_pos_r,
    input logic [6:0] occ_r,
    input logic [5:0] bound_r,
    input logic [1:0] read_count,
    input logic       overflow,
    input logic       fatal_r
);

  localparam int BUF_BASE = 2;
  // Cycles from a block at the PCS input to the line slot that stands for it
  localparam int LAG = 4;
  localparam logic [7:0] CW_SLOTS = 8'(CW_BLKS);

  // SIDEBAND RULE
  logic live;
  logic [SLOTS-1:0] idle;
  logic [SLOTS-1:0] keep;
  logic [SLOTS-1:0][4:0] pos;
  logic [SLOTS-1:0][6:0] deficit;
  logic [SLOTS-1:0][6:0] deficit_after;
  logic framed_r;
  logic [5:0] rule_bound_r;

  bat_fv_ds_side_rule #(
      .ASSUME(ASSUME_SIDE)
  ) u_rule (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sweep_busy   (i_sweep_busy),
      .i_xgmii        (i_xgmii),
      .i_side         (i_side),
      .o_live         (live),
      .o_idle         (idle),
      .o_keep         (keep),
      .o_pos          (pos),
      .o_deficit      (deficit),
      .o_deficit_after(deficit_after),
      .o_framed_r     (framed_r),
      .o_bound_r      (rule_bound_r)
  );

  // EXPECTED LINE POSITION AND OCCUPANCY
  // With K blocks kept and D deleted before a cycle, the line reaches slot
  // K + D four cycles later, which is (pos - deficit) mod 31. The buffer then
  // holds the kept blocks that the data slots before it have not read, plus
  // the blocks kept in this cycle.
  logic [4:0] line_pos;
  logic [6:0] occupancy;

  always_comb begin
    logic [7:0] slot;
    logic [7:0] unread;
    logic [1:0] wraps;
    slot  = 8'(pos[0]) + 2 * CW_SLOTS - 8'(deficit[0]);
    wraps = 2'd2;
    for (int i = 0; i < 2; i++) begin
      if (slot >= CW_SLOTS) begin
        slot  = slot - CW_SLOTS;
        wraps = wraps - 1'b1;
      end
    end
    unread = 8'(pos[0]) + 8'(wraps) * 8'(CW_DATA) - (slot < 8'(CW_DATA) ? slot : 8'(CW_DATA));
    line_pos = live ? slot[4:0] : '0;
    occupancy = live ? 7'(unread) + 7'(keep[0]) + 7'(keep[1]) : '0;
  end

  logic [LAG:1] live_q;
  logic [LAG:1][4:0] line_pos_q;
  logic [LAG:1][6:0] occupancy_q;
  logic [LAG:1][5:0] bound_q;
  logic [4:0] pos_q;
  logic [6:0] deficit_q;
  logic [SLOTS-1:0] idle_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_q      <= '0;
      line_pos_q  <= '0;
      occupancy_q <= '0;
      bound_q     <= '0;
    end else begin
      live_q      <= {live_q[LAG-1:1], live};
      line_pos_q  <= {line_pos_q[LAG-1:1], line_pos};
      occupancy_q <= {occupancy_q[LAG-1:1], occupancy};
      bound_q     <= {bound_q[LAG-1:1], rule_bound_r};
    end
  end

  always_ff @(posedge i_clk) begin
    pos_q     <= pos[0];
    deficit_q <= deficit[0];
    idle_q    <= idle;
  end

  // PROPERTIES
  logic bound_kept;
  logic no_overflow;
  logic no_underflow;
  logic occupancy_exact;
  logic line_exact;
  logic bound_exact;
  logic live_exact;
  logic state_exact;
  logic rule_state;

  always_comb begin
    bound_kept = occ_r <= 7'(BUF_BASE) + 7'(bound_r);
    no_overflow = !overflow && !fatal_r;
    no_underflow = occ_r >= 7'(read_count);
    occupancy_exact = occ_r == occupancy_q[LAG];
    line_exact = line_pos_r == line_pos_q[LAG];
    bound_exact = bound_r == bound_q[LAG-1];
    live_exact = {r_live_r, s_live_r, c_live_r, e_live_r} == live_q;
    state_exact = pos_r == pos_q && deficit_r == deficit_q && (!live_q[1] || e_idle_r == idle_q);
    // The rule's own state: a position inside the codeword, and a deficit
    // within the bound, or before the first /S/ the deficit of idle alone
    rule_state = pos[0] < 5'(CW_DATA) && rule_bound_r <= 6'd40
        && (framed_r ? 7'(rule_bound_r) >= deficit[0]
                     : rule_bound_r == '0 && (deficit[0] == '0 || (pos[0] == '0 && deficit[0] <= 7'(CW_PAR))));
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_occupancy_bound : assert (bound_kept);
      a_no_overflow : assert (no_overflow);
      a_no_underflow : assert (no_underflow);
      a_occupancy_exact : assert (occupancy_exact);
      a_line_exact : assert (line_exact);
      a_bound_exact : assert (bound_exact);
      a_live_exact : assert (live_exact);
      a_state_exact : assert (state_exact);
      a_rule_state : assert (rule_state);

      // Reachability of the cases the bound is made for
      c_bound_reached : cover (occ_r == 7'(BUF_BASE) + 7'(bound_r) && bound_r >= 6'd4);
      c_two_codewords : cover (occ_r >= 7'(BUF_BASE + 2 * CW_PAR));
      c_slot1_deleted : cover (live && deficit[0] == '0 && pos[0] == 5'(CW_DATA - 1) && !keep[1]);
      c_sop_slot1 : cover (live && i_side[1].sop && !keep[0]);
    end
  end
`else
  a_occupancy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bound_kept)
  else $error("PCS check: FEC buffer holds %0d, bound %0d + %0d", occ_r, BUF_BASE, bound_r);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) no_overflow)
  else $error("PCS check: FEC buffer overflow");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) no_underflow)
  else $error("PCS check: line read an unwritten block");

  a_occupancy_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_exact)
  else $error("PCS check: occupancy %0d, codeword arithmetic gives %0d", occ_r, occupancy_q[LAG]);

  a_line_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_exact)
  else $error("PCS check: line position %0d, expected %0d", line_pos_r, line_pos_q[LAG]);

  a_bound_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bound_exact)
  else $error("PCS check: bound %0d, latest sideband bound %0d", bound_r, bound_q[LAG-1]);

  a_live_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_exact)
  else $error("PCS check: pipeline start out of step");

  a_state_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_exact)
  else
    $error(
        "PCS check: position %0d deficit %0d, expected %0d and %0d",
        pos_r,
        deficit_r,
        pos_q,
        deficit_q
    );

  a_rule_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_state)
  else $error("PCS check: sideband rule state out of range");
`endif

endmodule
