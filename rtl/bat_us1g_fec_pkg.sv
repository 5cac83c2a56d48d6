// Code figures, field arithmetic and decoder records of the 1.25 Gb/s FEC.
package bat_us1g_fec_pkg;

  import bat_pkg::*;

  // RS(255,239)
  localparam int US1G_RS_K = 239;
  localparam int US1G_RS_T = 8;
  localparam int US1G_RS_PAR = 16;
  localparam int US1G_LEN_W = 8;  // block length k, and byte offsets in a block
  localparam int US1G_STAGE_CYCLES = 48;  // most cycles of a solver stage per codeword
  localparam int US1G_CW_QUEUE = 8;  // codeword queue entries
  localparam int US1G_TAG_W = 11;  // frame number and block index
  localparam int US1G_FRAME_NO_W = 7;
  localparam int US1G_BLOCK_W = 4;
  localparam int US1G_BLOCKS_MAX = 9;  // blocks of a frame of 2,007 protected bytes
  localparam int US1G_DECODE_MIN = 71;  // least m whose blocks are decoded

  typedef logic [US1G_RS_PAR-1:0][7:0] us1g_syn_t;  // [j] = r(alpha^j)
  typedef logic [US1G_RS_T:0][7:0] us1g_locator_t;  // [j] is the coefficient of x^j
  typedef logic [US1G_RS_T-1:0][7:0] us1g_evaluator_t;

  typedef enum logic [1:0] {
    US1G_CW_OK   = 2'd0,  // no error
    US1G_CW_CORR = 2'd1,
    US1G_CW_FAIL = 2'd2
  } us1g_verdict_e;

  // Decoder record of one codeword, kept in the correction store. Pairs are
  // in ascending offset (0 for the first data byte, k to k + 15 for parity),
  // and the entries past count are zero.
  typedef struct packed {
    us1g_verdict_e                        verdict;
    logic [3:0]                           count;     // corrections, 0 unless corrected
    logic [US1G_RS_T-1:0][US1G_LEN_W-1:0] position;
    logic [US1G_RS_T-1:0][7:0]            value;     // XORed into the byte at position
  } us1g_corr_t;

  // GF(2^8)
  function automatic logic [7:0] gf_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= shifted;
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? RS_FIELD_POLY[7:0] : 8'h00);
    end
    return product;
  endfunction

  // CONSTANT TABLES
  // Worked out at elaboration. These functions never run in simulation, so
  // they are left out of line coverage.
  /* verilator coverage_off */
  function automatic logic [RS_N-1:0][7:0] gf_power_table();
    logic [RS_N-1:0][7:0] power;
    power[0] = 8'h01;
    for (int e = 1; e < RS_N; e++) power[e] = gf_mul(power[e-1], 8'h02);
    return power;
  endfunction

  // Generator (x - alpha^0) ... (x - alpha^15), [i] the coefficient of x^i
  // below the leading one
  function automatic logic [US1G_RS_PAR-1:0][7:0] generator_table();
    logic [RS_N-1:0][7:0] power;
    logic [US1G_RS_PAR:0][7:0] product;
    power = gf_power_table();
    product = '0;
    product[0] = 8'h01;
    for (int r = 0; r < US1G_RS_PAR; r++) begin
      for (int i = US1G_RS_PAR; i > 0; i--) begin
        product[i] = product[i-1] ^ gf_mul(product[i], power[r]);
      end
      product[0] = gf_mul(product[0], power[r]);
    end
    return product[US1G_RS_PAR-1:0];
  endfunction

  function automatic logic [255:0][7:0] gf_inverse_table();
    logic [RS_N-1:0][7:0] power;
    logic [255:0][7:0] inverse;
    power = gf_power_table();
    inverse[0] = 8'h00;
    for (int e = 0; e < RS_N; e++) inverse[power[e]] = power[(RS_N-e)%RS_N];
    return inverse;
  endfunction
  /* verilator coverage_on */

endpackage
