// 1G RECEIVER
module bat_cover_us1g_pcs
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_rx_reset,
    input us1g_pcs_evt_t                    o_evt1g,
    input us1g_byte_t    [CG_PER_CYCLE-1:0] o_byte,
    input us1g_ctx_t                        o_ctx,
    input logic          [             1:0] o_code_err,
    // The lock and the code-groups are not visible at the ports
    input us1g_word_t                       cg_word,
    input us1g_dec_t     [CG_PER_CYCLE-1:0] dec,
    input logic                             lost
);

  logic lost_since_lock;  // lock was lost and no receiver reset followed
  logic fec_frame;
  logic idle1, idle2, start, fstart, term, extend, errprop;
  logic fec_data_end, fec_parity_end;

  // The code-groups of a cycle in line order, with the one before them
  us1g_dec_t prev_r;

  always_comb begin
    us1g_dec_t earlier;
    earlier = prev_r;
    idle1 = 1'b0;
    idle2 = 1'b0;
    start = 1'b0;
    fstart = 1'b0;
    term = 1'b0;
    extend = 1'b0;
    errprop = 1'b0;
    for (int k = 0; k < CG_PER_CYCLE; k++) begin
      if (dec[k].valid && (dec[k].ok_n || dec[k].ok_p)) begin
        if (earlier.valid && earlier.comma && earlier.even && !dec[k].special) begin
          idle1 |= dec[k].value == 8'hC5;  // D5.6
          idle2 |= dec[k].value == 8'h50;  // D16.2
        end
        if (dec[k].special) begin
          start |= dec[k].value == K27_7 && dec[k].even;
          fstart |= dec[k].value == K28_2 && dec[k].even;
          term |= dec[k].value == K29_7;
          extend |= dec[k].value == K23_7;
          errprop |= dec[k].value == K30_7;
        end
      end
      if (dec[k].valid) earlier = dec[k];
    end
  end

  always_comb begin
    fec_data_end   = 1'b0;
    fec_parity_end = 1'b0;
    for (int k = 0; k < CG_PER_CYCLE; k++) begin
      if (o_byte[k].valid && (o_byte[k].first ? o_ctx.fec : fec_frame)) begin
        fec_data_end |= o_byte[k].data_last;
        fec_parity_end |= o_byte[k].last && o_byte[k].parity && !o_byte[k].bad;
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_r <= '0;
      lost_since_lock <= 1'b0;
      fec_frame <= 1'b0;
    end else begin
      for (int k = 0; k < CG_PER_CYCLE; k++) if (dec[k].valid) prev_r <= dec[k];
      if (i_rx_reset || cg_word.start) lost_since_lock <= 1'b0;
      if (lost) lost_since_lock <= 1'b1;
      for (int k = 0; k < CG_PER_CYCLE; k++)
      if (o_byte[k].valid && o_byte[k].first) fec_frame <= o_ctx.fec;
    end
  end

  // LOCK
  c_pcs1g_lock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cg_word.start);

  c_pcs1g_lock_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lost);

  c_pcs1g_relock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cg_word.start && lost_since_lock && !i_rx_reset);

  // ORDERED SETS
  c_pcs1g_os_idle1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) idle1);

  c_pcs1g_os_idle2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) idle2);

  c_pcs1g_os_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start);

  c_pcs1g_os_fec_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fstart);

  c_pcs1g_os_term :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) term);

  c_pcs1g_os_extend :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) extend);

  c_pcs1g_os_errprop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) errprop);

  // FEC frame delimiters as the frame bytes mark them
  c_pcs1g_fec_data_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fec_data_end);

  c_pcs1g_fec_parity_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fec_parity_end);

  // LINE ERRORS
  c_pcs1g_code_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_code_err != '0);

  // EVENTS
  c_pcs1g_accept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt1g.accept);

  c_pcs1g_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt1g.cut);

  c_pcs1g_collision :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt1g.collision);

endmodule

// 1G DELINEATION
// The running disparity is state of the delineation step, so this group reads
// it and the code-group that the step classes first in each word.
module bat_cover_us1g_pcs_frame
  import bat_pkg::*;
  import bat_us1g_pkg::*;
#(
    parameter int HIST = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  alive,
    input logic                  rd,
    input logic       [     2:0] frame,
    input us1g_word_t            word,
    input logic       [     3:0] ahead,
    input us1g_dec_t  [HIST-1:0] hist_r,
    input logic       [HIST-1:0] plain_at,
    input logic       [HIST-1:0] fec_at
);

  localparam logic [2:0] OUTSIDE = 3'd0;
  localparam logic [2:0] START = 3'd1;

  logic [2:0] at;
  us1g_dec_t x;
  logic classed;
  logic column_ok;
  logic other_ok;

  // The first code-group of the word, classed in the column of the state
  // before it, as the step does
  assign at = 3'(int'(ahead) + int'(word.count) - 1);
  assign x = hist_r[at];
  assign classed = word.count != '0 && alive && !word.start && frame != START
      && !(frame == OUTSIDE && (plain_at[at] || fec_at[at]));
  assign column_ok = rd ? x.ok_p : x.ok_n;
  assign other_ok = rd ? x.ok_n : x.ok_p;

  c_pcs1g_disparity_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) classed && !column_ok && other_ok);

  c_pcs1g_code_violation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) classed && !x.ok_n && !x.ok_p);

endmodule

bind bat_us1g_pcs bat_cover_us1g_pcs u_cover_us1g_pcs (.*);
bind bat_us1g_pcs_frame bat_cover_us1g_pcs_frame #(
    .HIST(HIST)
) u_cover_us1g_pcs_frame (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .alive   (state_r.alive),
    .rd      (state_r.rd),
    .frame   (state_r.frame),
    .word    (word),
    .ahead   (ahead),
    .hist_r  (hist_r),
    .plain_at(plain_at),
    .fec_at  (fec_at)
);
