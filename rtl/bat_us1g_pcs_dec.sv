// 8b/10b decoder, running disparity and lock strikes of the 1.25 Gb/s receiver.
module bat_us1g_pcs_dec
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input us1g_cg_t   [CG_PER_CYCLE-1:0] i_cg,
    input us1g_word_t                    i_word,

    output logic                          o_lost,  // the fourth strike, in this cycle
    output us1g_dec_t  [CG_PER_CYCLE-1:0] o_dec,
    output us1g_word_t                    o_word
);

  localparam logic [1023:0][DEC_W-1:0] DECODE = cg_decode_table();

  function automatic cg_kind_e special_kind(input logic [7:0] byte_value);
    case (byte_value)
      K28_5:   return CG_COMMA;
      K27_7:   return CG_START;
      K28_2:   return CG_FSTART;
      K29_7:   return CG_TERM;
      K23_7:   return CG_EXTEND;
      default: return CG_ERRPROP;
    endcase
  endfunction

  // RUNNING DISPARITY AND STRIKES
  // The code-groups of a word that follow the fourth strike, and those of the
  // word after it, which the gearbox took before the lock fell, are dropped.
  logic       rd_r;
  logic [1:0] strikes_r;
  logic [1:0] good_r;
  logic       kill_r;

  logic       rd_nxt;
  logic [1:0] strikes_nxt;
  logic [1:0] good_nxt;
  logic       lost;

  always_comb begin
    logic             rd;
    logic [      2:0] strikes;
    logic [      1:0] good;
    logic [DEC_W-1:0] entry;
    logic             valid;
    logic             other;
    logic             alive;

    rd = i_word.start ? i_word.rd : rd_r;
    strikes = i_word.start ? 3'd0 : {1'b0, strikes_r};
    good = i_word.start ? 2'd0 : good_r;
    lost = 1'b0;
    alive = !kill_r;
    o_word = i_word;
    o_word.count = '0;
    if (kill_r) o_word.finish = 1'b0;

    for (int i = 0; i < CG_PER_CYCLE; i++) begin
      entry = DECODE[i_cg[i].raw];
      valid = rd ? entry[9] : entry[10];
      other = rd ? entry[10] : entry[9];

      o_dec[i].valid = i_cg[i].valid && alive;
      o_dec[i].raw = i_cg[i].raw;
      o_dec[i].even = i_cg[i].even;
      o_dec[i].burst = i_cg[i].burst;
      o_dec[i].rel = i_cg[i].rel;
      o_dec[i].comma = entry[8] && entry[7:0] == K28_5;

      // A disparity error stands for its table byte, every other invalid or
      // special code-group for zero
      if (!valid) begin
        o_dec[i].kind = CG_INVALID;
        o_dec[i].data = other && !entry[8] ? entry[7:0] : 8'h00;
      end else if (entry[8]) begin
        o_dec[i].kind = (entry[7:0] == K28_5 && !i_cg[i].even) ? CG_INVALID :
            special_kind(entry[7:0]);
        o_dec[i].data = 8'h00;
      end else begin
        o_dec[i].kind = CG_DATA;
        o_dec[i].data = entry[7:0];
      end

      if (o_dec[i].valid) begin
        o_word.count = o_word.count + 2'd1;
        rd = cg_rd(i_cg[i].raw, rd);
        if (o_dec[i].kind == CG_INVALID) begin
          strikes = strikes + 3'd1;
          good = 2'd0;
        end else if (strikes != 3'd0) begin
          if (good == 2'(GOOD_RUN - 1)) begin
            strikes = strikes - 3'd1;
            good = 2'd0;
          end else begin
            good = good + 2'd1;
          end
        end
        if (strikes == 3'(STRIKES_LOST)) begin
          lost = 1'b1;
          alive = 1'b0;
          o_word.finish = 1'b1;
          o_word.lost = 1'b1;
        end
      end
    end

    rd_nxt = rd;
    strikes_nxt = strikes[1:0];
    good_nxt = good;
  end

  assign o_lost = lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_r      <= 1'b0;
      strikes_r <= '0;
      good_r    <= '0;
      kill_r    <= 1'b0;
    end else begin
      rd_r      <= rd_nxt;
      strikes_r <= lost ? 2'd0 : strikes_nxt;
      good_r    <= lost ? 2'd0 : good_nxt;
      kill_r    <= lost;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_kill_one_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kill_r |-> !lost)
  else $error("bat_us1g_pcs_dec: lock lost twice in a row");

  a_start_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word.start |-> !kill_r)
  else $error("bat_us1g_pcs_dec: a burst started in a dropped word");
`endif

endmodule
