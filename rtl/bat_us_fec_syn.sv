// Decoder lane syndromes: block pairing, 65-bit gearbox and 16-symbol Horner steps.
module bat_us_fec_syn
  import bat_pkg::*;
#(
    parameter int INDEX_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SLOTS-1:0] i_member,  // slot holds a block of this lane
    input logic [SLOTS-1:0][FEC_BLK_W-1:0] i_code,  // block as it sits in the codeword
    input blk_kind_e [SLOTS-1:0] i_kind,
    input logic [SLOTS-1:0][INDEX_W-1:0] i_index,
    input logic [SLOTS-1:0] i_start,  // codeword of this lane starts in the slot

    output logic                    o_pair,         // lane cycle: a block pair is taken
    output logic                    o_pair_first,
    output logic                    o_pair_last,
    output logic [INDEX_W-1:0]      o_data_blocks,  // k of the codeword being taken
    output logic                    o_valid,        // o_syn is final
    output logic [ RS_PAR-1:0][7:0] o_syn           // [j] = r(alpha^j), positions shifted
);

  localparam int SYM_W = 8;
  localparam int GROUP_SYMS = 16;
  localparam int GROUP_W = GROUP_SYMS * SYM_W;
  localparam int PAIRS = 16;  // 31 blocks, 16 groups of 16 symbols
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int OFFSET_W = 6;  // block offsets 0 to 32 inside a half window
  localparam int HALF_W = 64;  // window position of the odd block's offset 0
  localparam int WIN_W = 160;  // odd parity block ends at 64 + 32 + 64
  localparam int CARRY_W = WIN_W - GROUP_W;

  // GF(2^8)
  function automatic logic [7:0] gf_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) product ^= shifted;
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? RS_FIELD_POLY[7:0] : 8'h00);
    end
    return product;
  endfunction

  // CONSTANT TABLES
  // Worked out at elaboration. These functions never run in simulation, so
  // they are left out of line coverage.
  /* verilator coverage_off */
  function automatic logic [RS_N-1:0][7:0] power_table();
    logic [RS_N-1:0][7:0] power;
    power[0] = 8'h01;
    for (int e = 1; e < RS_N; e++) power[e] = gf_mul(power[e-1], 8'h02);
    return power;
  endfunction
  /* verilator coverage_on */

  localparam logic [RS_N-1:0][7:0] POWER = power_table();

  /* verilator coverage_off */
  // Row b is bit b of syndrome j's step term, column 8i+a is bit a of group
  // symbol i, weighted alpha^(j (15 - i)).
  function automatic logic [SYM_W-1:0][GROUP_W-1:0] horner_rows(input int j);
    logic [SYM_W-1:0][GROUP_W-1:0] rows;
    logic [7:0] column;
    for (int i = 0; i < GROUP_SYMS; i++) begin
      for (int a = 0; a < SYM_W; a++) begin
        column = gf_mul(POWER[(j*(GROUP_SYMS-1-i))%RS_N], 8'(1 << a));
        for (int b = 0; b < SYM_W; b++) rows[b][SYM_W*i+a] = column[b];
      end
    end
    return rows;
  endfunction

  function automatic logic [RS_PAR-1:0][7:0] step_weights();
    logic [RS_PAR-1:0][7:0] weights;
    for (int j = 0; j < RS_PAR; j++) weights[j] = POWER[(j*GROUP_SYMS)%RS_N];
    return weights;
  endfunction
  /* verilator coverage_on */

  localparam logic [RS_PAR-1:0][7:0] STEP_WEIGHT = step_weights();

  // PAIR SCHEDULE
  // A codeword that starts in slot 1 pairs each slot-1 block with the next
  // cycle's slot-0 block, so its lane cycles run one cycle later.
  logic run_r;
  logic [PAIR_W-1:0] pair_r;
  logic late_r;
  logic take;
  logic [PAIR_W-1:0] pair_now;
  logic late_now;

  assign take = i_start[0] || run_r;
  assign pair_now = i_start[0] ? '0 : pair_r;
  assign late_now = i_start[0] ? 1'b0 : late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= 1'b0;
      pair_r <= '0;
      late_r <= 1'b0;
    end else if (i_start[0]) begin
      run_r  <= 1'b1;
      pair_r <= PAIR_W'(1);
      late_r <= 1'b0;
    end else if (i_start[1]) begin
      run_r  <= 1'b1;
      pair_r <= '0;
      late_r <= 1'b1;
    end else if (run_r) begin
      run_r  <= pair_r != PAIR_W'(PAIRS - 1);
      pair_r <= pair_r + 1'b1;
    end
  end

  // SLOT-1 HOLD
  logic hold_member_r;
  logic [FEC_BLK_W-1:0] hold_code_r;
  blk_kind_e hold_kind_r;
  logic [INDEX_W-1:0] hold_index_r;

  always_ff @(posedge i_clk) begin
    hold_code_r  <= i_code[1];
    hold_kind_r  <= i_kind[1];
    hold_index_r <= i_index[1];
    if (!i_rst_n) hold_member_r <= 1'b0;
    else hold_member_r <= i_member[1];
  end

  // EVEN AND ODD BLOCK OF THE PAIR
  logic even_member;
  logic [FEC_BLK_W-1:0] even_code;
  blk_kind_e even_kind;
  logic [INDEX_W-1:0] even_index;
  logic odd_member;
  logic [FEC_BLK_W-1:0] odd_code;
  blk_kind_e odd_kind;
  logic [INDEX_W-1:0] odd_index;

  assign even_member = late_now ? hold_member_r : i_member[0];
  assign even_code = late_now ? hold_code_r : i_code[0];
  assign even_kind = late_now ? hold_kind_r : i_kind[0];
  assign even_index = late_now ? hold_index_r : i_index[0];
  assign odd_member = late_now ? i_member[0] : i_member[1];
  assign odd_code = late_now ? i_code[0] : i_code[1];
  assign odd_kind = late_now ? i_kind[0] : i_kind[1];
  assign odd_index = late_now ? i_index[0] : i_index[1];

  // DATA BLOCK COUNT
  logic [ INDEX_W-1:0] k_r;
  logic [ INDEX_W-1:0] k_now;
  logic [OFFSET_W-1:0] parity_offset;

  assign k_now = (even_member && even_kind == BK_LAST_DATA) ? even_index + 1'b1 : k_r;

  // Parity starts at the next whole symbol: window offset roundup8(k)
  assign parity_offset = (OFFSET_W'(k_now) + OFFSET_W'(7)) & ~OFFSET_W'(7);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) k_r <= INDEX_W'(CW_DATA);
    else if (take && odd_member && odd_kind == BK_LAST_DATA) k_r <= odd_index + 1'b1;
    else if (take && even_member && even_kind == BK_LAST_DATA) k_r <= even_index + 1'b1;
  end

  // GEARBOX
  // Data block b sits at window offset b (even) or 64 + b (odd), parity at
  // roundup8(k) or 64 + roundup8(k). Bits above 128 carry into the next group.
  logic [OFFSET_W-1:0] even_offset;
  logic [OFFSET_W-1:0] odd_offset;
  logic [WIN_W-1:0] even_bits;
  logic [WIN_W-1:0] odd_bits;
  logic [WIN_W-1:0] window;
  logic [CARRY_W-1:0] carry_r;
  logic [GROUP_W-1:0] group_r;
  logic group_valid_r;
  logic [PAIR_W-1:0] group_index_r;

  assign even_offset = (even_kind == BK_PARITY) ? parity_offset : OFFSET_W'(even_index);
  assign odd_offset = (odd_kind == BK_PARITY) ? parity_offset : OFFSET_W'(odd_index);
  assign even_bits = even_member ? WIN_W'(even_code) << even_offset : '0;
  assign odd_bits = odd_member ? WIN_W'(odd_code) << (OFFSET_W + 1)'(HALF_W + int'(odd_offset)) : '0;
  assign window = (pair_now == '0 ? '0 : WIN_W'(carry_r)) | even_bits | odd_bits;

  always_ff @(posedge i_clk) begin
    group_r       <= window[GROUP_W-1:0];
    carry_r       <= window[WIN_W-1:GROUP_W];
    group_index_r <= pair_now;
    if (!i_rst_n) group_valid_r <= 1'b0;
    else group_valid_r <= take;
  end

  // HORNER STEP TERMS
  logic [RS_PAR-1:0][7:0] term;
  logic [RS_PAR-1:0][7:0] term_r;
  logic term_valid_r;
  logic [PAIR_W-1:0] term_index_r;

  for (genvar j = 0; j < RS_PAR; j++) begin : g_term
    localparam logic [SYM_W-1:0][GROUP_W-1:0] ROWS = horner_rows(j);

    always_comb begin
      for (int b = 0; b < SYM_W; b++) term[j][b] = ^(group_r & ROWS[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    term_r       <= term;
    term_index_r <= group_index_r;
    if (!i_rst_n) term_valid_r <= 1'b0;
    else term_valid_r <= group_valid_r;
  end

  // ACCUMULATE
  // Every codeword takes 16 groups, with zeros after its last symbol. That
  // multiplies the received word by x^(256 - n), a cyclic shift the code
  // allows, so transmitted symbol u sits at x^(255 - u) whatever k is.
  logic [RS_PAR-1:0][7:0] syn_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (term_valid_r) begin
      for (int j = 0; j < RS_PAR; j++) begin
        syn_r[j] <= (term_index_r == '0 ? 8'h00 : gf_mul(syn_r[j], STEP_WEIGHT[j])) ^ term_r[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_r <= 1'b0;
    else done_r <= term_valid_r && term_index_r == PAIR_W'(PAIRS - 1);
  end

  assign o_pair = take;
  assign o_pair_first = take && pair_now == '0;
  assign o_pair_last = take && pair_now == PAIR_W'(PAIRS - 1);
  assign o_data_blocks = k_r;
  assign o_valid = done_r;
  assign o_syn = syn_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_start |-> !run_r)
  else $error("bat_us_fec_syn: codeword start while the lane is still taking blocks");

  a_pair_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> ((even_bits & odd_bits) == '0
      && ((pair_now == '0 ? '0 : WIN_W'(carry_r)) & (even_bits | odd_bits)) == '0))
  else $error("bat_us_fec_syn: blocks overlap in the gearbox");

  a_member_in_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_member |-> take || i_start[1])
  else $error("bat_us_fec_syn: lane block outside the lane's cycles");
`endif

endmodule
