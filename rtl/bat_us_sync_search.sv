// Burst delimiter search over every bit offset of the received stream.
module bat_us_sync_search
  import bat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  [PMA_W-1:0] i_data,
    input time_t             i_now,
    input logic  [      3:0] i_tol,

    // Word stream for the aligner, one cycle ahead of the hit stage
    output logic [PMA_W-1:0] o_word,

    // Hit stage
    output time_t        o_word_time,  // first bit of the word holding the hit
    output logic         o_hit,
    output logic   [7:0] o_shift,      // first block after the delimiter, bits past the word start
    output ltime_t       o_bd_time
);

  localparam int DIST_W = 4;
  localparam logic [DIST_W-1:0] DIST_SAT = '1;
  localparam int SHIFT_W = 8;

  typedef logic [DIST_W-1:0] dist_t;

  function automatic dist_t popcount_sat(input logic [BLK_W-1:0] bits);
    logic [6:0] count;
    count = '0;
    for (int i = 0; i < BLK_W; i++) count = count + 7'(bits[i]);
    return (count > 7'(DIST_SAT)) ? DIST_SAT : DIST_W'(count);
  endfunction

  // WORD PIPELINE
  logic [PMA_W-1:0] word0_r;
  logic [PMA_W-1:0] word1_r;
  logic [PMA_W-1:0] word2_r;
  time_t time0_r;
  time_t time1_r;
  time_t time2_r;
  tq_t time2_up_r;  // time2_r.tq + 1

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word0_r <= '0;
      word1_r <= '0;
      word2_r <= '0;
      time0_r <= '0;
      time1_r <= '0;
      time2_r <= '0;
      time2_up_r <= tq_t'(1);
    end else begin
      word0_r <= i_data;
      word1_r <= word0_r;
      word2_r <= word1_r;
      time0_r <= i_now;
      time1_r <= time0_r;
      time2_r <= time1_r;
      time2_up_r <= time1_r.tq + 1'b1;
    end
  end

  assign o_word = word2_r;

  // DISTANCES
  // Candidate o starts at bit o of word1 and runs into word0.
  logic [2*PMA_W-1:0] pair;
  dist_t distance[PMA_W];
  dist_t distance_r[PMA_W];

  assign pair = {word0_r, word1_r};

  always_comb begin
    for (int o = 0; o < PMA_W; o++) begin
      distance[o] = popcount_sat(pair[o+:BLK_W] ^ BURST_DELIM);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int o = 0; o < PMA_W; o++) distance_r[o] <= DIST_SAT;
    end else begin
      for (int o = 0; o < PMA_W; o++) distance_r[o] <= distance[o];
    end
  end

  // EARLIEST MATCH
  logic [3:0] tol_r;
  logic [PMA_W-1:0] match;
  logic [PMA_W-1:0] first;
  logic [SHIFT_W-1:0] shift;
  logic [1:0] fifth_add;
  logic [3:0] fifth_sum;
  linebit_t lbit;
  time_t bd_coarse;

  // The tolerance is registered, so a BD_TOL write applies one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tol_r <= '0;
    else tol_r <= (i_tol > 4'(BD_TOL_MAX)) ? 4'(BD_TOL_MAX) : i_tol;
  end

  always_comb begin
    for (int o = 0; o < PMA_W; o++) match[o] = distance_r[o] <= tol_r;
  end

  // Isolate the lowest set bit, then read the offset's constants through it
  assign first = match & (~match + 1'b1);

  always_comb begin
    shift = '0;
    fifth_add = '0;
    lbit = '0;
    for (int o = 0; o < PMA_W; o++) begin
      if (first[o]) begin
        shift = shift | SHIFT_W'(o + BLK_W);
        fifth_add = fifth_add | 2'(o / BITS_PER_FIFTH);
        lbit = lbit | linebit_t'(o % BITS_PER_FIFTH);
      end
    end
  end

  // The carry into the TQ picks a precomputed increment, so the offset
  // search does not feed a 32-bit carry chain.
  assign fifth_sum = {1'b0, time2_r.fifth} + 4'(fifth_add);
  assign bd_coarse.tq = fifth_sum >= 4'd5 ? time2_up_r : time2_r.tq;
  assign bd_coarse.fifth = fifth_sum >= 4'd5 ? 3'(fifth_sum - 4'd5) : 3'(fifth_sum);

  // HIT STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_word_time <= '0;
      o_hit       <= 1'b0;
      o_shift     <= '0;
      o_bd_time   <= '0;
    end else begin
      o_word_time <= time2_r;
      o_hit       <= match != '0;
      o_shift     <= shift;
      o_bd_time   <= '{tq: bd_coarse.tq, fifth: bd_coarse.fifth, lbit: lbit};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(first))
  else $error("bat_us_sync_search: more than one earliest match");

  a_first_is_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      match != '0 |-> (first & match) != '0 && ((first - 1'b1) & match) == '0)
  else $error("bat_us_sync_search: earliest match is not the lowest offset");

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hit |-> o_shift >= SHIFT_W'(BLK_W) && o_shift < SHIFT_W'(PMA_W + BLK_W))
  else $error("bat_us_sync_search: block offset out of range");
`endif

endmodule
