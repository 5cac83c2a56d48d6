// RS(255,223) parity of 27-block codewords, 16 symbols per cycle.
module bat_rs_enc
  import bat_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic [ SLOTS-1:0]            i_valid,   // slot carries a data block
    input  logic [ SLOTS-1:0][BLK_W-1:0] i_blk,     // as transmitted, scrambled
    input  logic [ SLOTS-1:0]            i_first,   // data position 0 of a codeword
    input  logic [ SLOTS-1:0]            i_last,    // data position 26
    output logic [RS_PAR-1:0][      7:0] o_parity,  // [0] leaves first
    output logic                         o_done     // o_parity holds a new codeword
);

  localparam int SYM_W = 8;
  localparam int CHUNK_SYMS = 16;
  localparam int CHUNK_W = CHUNK_SYMS * SYM_W;
  localparam int CHUNKS = 14;  // 223 symbols plus one leading zero
  localparam int DATA_SYMS = 220;  // 27 blocks of 65 bits and the pad
  localparam int LEAD_ZEROS = CHUNKS * CHUNK_SYMS - DATA_SYMS;  // 4, all in chunk 0
  localparam int FIRST_W = CHUNK_W - LEAD_ZEROS * SYM_W;  // 96 data bits in chunk 0
  localparam int PAD_BITS = DATA_SYMS * SYM_W - CW_DATA * FEC_BLK_W;  // 5
  localparam int PAR_W = RS_PAR * SYM_W;
  localparam int GEAR_W = 256;
  localparam int LEVEL_W = $clog2(GEAR_W + 1);
  localparam int IN_W = SLOTS * FEC_BLK_W;

  // GF(2^8) AND THE FEEDBACK MATRIX
  // The matrix is worked out at elaboration: row 8j+b is bit b of symbol j of
  // F(x) x^32 mod g(x), column 8e+a is bit a of symbol e of F. These functions
  // never run in simulation, so they are left out of line coverage.
  /* verilator coverage_off */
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

  function automatic logic [PAR_W-1:0][CHUNK_W-1:0] feedback_matrix();
    logic [RS_PAR:0][7:0] gen;
    logic [RS_PAR-1:0][7:0] power;
    logic [RS_PAR-1:0][CHUNK_SYMS-1:0][7:0] table_t;
    logic [PAR_W-1:0][CHUNK_W-1:0] matrix;
    logic [7:0] root;
    logic [7:0] top;
    logic [7:0] product;

    // g(x) = (x - alpha^0) ... (x - alpha^31)
    gen = '0;
    gen[0] = 8'h01;
    root = 8'h01;
    for (int i = 0; i < RS_PAR; i++) begin
      for (int k = RS_PAR; k > 0; k--) gen[k] = gen[k-1] ^ gf_mul(gen[k], root);
      gen[0] = gf_mul(gen[0], root);
      root   = gf_mul(root, 8'h02);
    end

    // Column e is x^(32+e) mod g(x)
    for (int j = 0; j < RS_PAR; j++) power[j] = gen[j];
    for (int e = 0; e < CHUNK_SYMS; e++) begin
      for (int j = 0; j < RS_PAR; j++) table_t[j][e] = power[j];
      top = power[RS_PAR-1];
      for (int j = RS_PAR - 1; j > 0; j--) power[j] = power[j-1] ^ gf_mul(top, gen[j]);
      power[0] = gf_mul(top, gen[0]);
    end

    for (int j = 0; j < RS_PAR; j++) begin
      for (int e = 0; e < CHUNK_SYMS; e++) begin
        for (int a = 0; a < SYM_W; a++) begin
          product = gf_mul(table_t[j][e], 8'(1 << a));
          for (int b = 0; b < SYM_W; b++) matrix[SYM_W*j+b][SYM_W*e+a] = product[b];
        end
      end
    end
    return matrix;
  endfunction

  /* verilator coverage_on */

  localparam logic [PAR_W-1:0][CHUNK_W-1:0] FB_MATRIX = feedback_matrix();

  // GEARBOX
  logic [GEAR_W-1:0] gear_r;
  logic [LEVEL_W-1:0] level_r;
  logic [3:0] chunk_r;
  logic [LEVEL_W-1:0] need;
  logic emit;
  logic last_chunk;
  logic [LEVEL_W-1:0] kept_level;
  logic [LEVEL_W-1:0] in_bits;
  logic [IN_W-1:0] in_data;
  logic [SLOTS-1:0][FEC_BLK_W-1:0] reduced;
  logic [3:0] chunk_after;

  // Block bit 0, then bits 2 to 65
  always_comb begin
    for (int s = 0; s < SLOTS; s++) reduced[s] = {i_blk[s][BLK_W-1:2], i_blk[s][0]};
  end

  // The pad bits are zero already, so the last block only counts them
  always_comb begin
    in_data = '0;
    in_bits = '0;
    if (i_valid[0]) begin
      in_data = IN_W'(reduced[0]);
      in_bits = LEVEL_W'(FEC_BLK_W);
      if (i_valid[1]) begin
        in_data = {reduced[1], reduced[0]};
        in_bits = LEVEL_W'(2 * FEC_BLK_W);
      end
    end else if (i_valid[1]) begin
      in_data = IN_W'(reduced[1]);
      in_bits = LEVEL_W'(FEC_BLK_W);
    end
    if (|(i_valid & i_last)) in_bits = in_bits + LEVEL_W'(PAD_BITS);
  end

  assign need = (chunk_r == '0) ? LEVEL_W'(FIRST_W) : LEVEL_W'(CHUNK_W);
  assign emit = level_r >= need;
  assign last_chunk = chunk_r == 4'(CHUNKS - 1);
  assign kept_level = emit ? level_r - need : level_r;
  assign chunk_after = !emit ? chunk_r : last_chunk ? '0 : chunk_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gear_r  <= '0;
      level_r <= '0;
      chunk_r <= '0;
    end else begin
      gear_r  <= (emit ? gear_r >> need : gear_r) | (GEAR_W'(in_data) << kept_level);
      level_r <= kept_level + in_bits;
      chunk_r <= chunk_after;
    end
  end

  // PARALLEL LFSR
  // u[0] is the first symbol of the chunk. Chunk 0 starts with four zero
  // symbols, so its 96 data bits fill the last twelve.
  logic [RS_PAR-1:0][7:0] rem_r;
  logic [RS_PAR-1:0][7:0] rem_nxt;
  logic [RS_PAR-1:0][7:0] rem_in;
  logic [CHUNK_SYMS-1:0][7:0] u;
  logic [CHUNK_SYMS-1:0][7:0] fb;
  logic [PAR_W-1:0] fb_product;

  assign u = (chunk_r == '0) ? {gear_r[FIRST_W-1:0], {(CHUNK_W - FIRST_W) {1'b0}}} :
      gear_r[CHUNK_W-1:0];
  assign rem_in = (chunk_r == '0) ? '0 : rem_r;

  always_comb begin
    for (int e = 0; e < CHUNK_SYMS; e++) fb[e] = rem_in[CHUNK_SYMS+e] ^ u[CHUNK_SYMS-1-e];
    for (int row = 0; row < PAR_W; row++) fb_product[row] = ^(fb & FB_MATRIX[row]);
    rem_nxt = fb_product;
    for (int j = CHUNK_SYMS; j < RS_PAR; j++) rem_nxt[j] = rem_nxt[j] ^ rem_in[j-CHUNK_SYMS];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rem_r <= '0;
    else if (emit) rem_r <= rem_nxt;
  end

  // PARITY OUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_parity <= '0;
      o_done   <= 1'b0;
    end else begin
      o_done <= emit && last_chunk;
      if (emit && last_chunk) begin
        for (int n = 0; n < RS_PAR; n++) o_parity[n] <= rem_nxt[RS_PAR-1-n];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_gear_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (LEVEL_W + 1)'(kept_level) + (LEVEL_W + 1)'(in_bits) <= (LEVEL_W + 1)'(GEAR_W))
  else $error("bat_rs_enc: gearbox overflow");

  a_first_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |(i_valid & i_first) |-> kept_level == '0 && chunk_after == '0)
  else $error("bat_rs_enc: codeword start with the previous codeword unfinished");

  a_first_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[1] && i_first[1] |-> !i_valid[0])
  else $error("bat_rs_enc: codeword start behind another block");

  a_last_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[0] && i_last[0] |-> !i_valid[1])
  else $error("bat_rs_enc: block after the 27th in one cycle");
`endif

endmodule
