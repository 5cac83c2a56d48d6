// Chien search and Forney error values, 16 positions per cycle, with the codeword verdict.
module bat_us_fec_chien
  import bat_pkg::*;
#(
    parameter int INDEX_W = 5,
    parameter int SEQ_W   = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_start,
    input logic [     RS_T:0][7:0] i_lambda,
    input logic [   RS_T-1:0][7:0] i_omega,
    input logic [        5:0]      i_order,
    input logic [INDEX_W-1:0]      i_data_blocks,
    input logic                    i_frame_ok,
    input logic [  SEQ_W-1:0]      i_seq,

    // Error values of transmitted symbols 16g to 16g+15, zero off the roots
    output logic             o_err_valid,
    output logic [ 3:0]      o_err_group,
    output logic [15:0][7:0] o_err,

    // Verdict, held until the next one
    output logic             o_dec_valid,  // one cycle, the verdict is new
    output logic             o_pass,
    output logic [      4:0] o_symbols,    // locator degree, corrected symbols when passed
    output logic [SEQ_W-1:0] o_seq
);

  localparam int SYM_W = 8;
  localparam int POS = 16;  // positions per cycle
  localparam int GROUPS = 16;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int LAMBDA_N = RS_T + 1;
  localparam int LAMBDA_W = LAMBDA_N * SYM_W;
  localparam int OMEGA_W = RS_T * SYM_W;
  localparam int POS_W = 9;  // symbol positions and counts up to 255 and beyond for broken k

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
  // Inverse through logarithms, zero maps to zero
  function automatic logic [255:0][7:0] inverse_table();
    logic [255:0][7:0] inverse;
    inverse[0] = 8'h00;
    for (int e = 0; e < RS_N; e++) inverse[POWER[e]] = POWER[(RS_N-e)%RS_N];
    return inverse;
  endfunction

  // Row b is bit b of the sum at position i, column 8k+a is bit a of
  // coefficient k, weighted alpha^(i k) for the terms with k of the given parity.
  function automatic logic [SYM_W-1:0][LAMBDA_W-1:0] lambda_rows(input int i, input bit odd);
    logic [SYM_W-1:0][LAMBDA_W-1:0] rows;
    logic [7:0] column;
    for (int k = 0; k < LAMBDA_N; k++) begin
      for (int a = 0; a < SYM_W; a++) begin
        column = ((k % 2 == 1) == odd) ? gf_mul(POWER[(i*k)%RS_N], 8'(1 << a)) : 8'h00;
        for (int b = 0; b < SYM_W; b++) rows[b][SYM_W*k+a] = column[b];
      end
    end
    return rows;
  endfunction

  // The same for omega, weighted alpha^(i (m + 2t)): the factor alpha^(2t u)
  // of Forney's formula rides along with the evaluation.
  function automatic logic [SYM_W-1:0][OMEGA_W-1:0] omega_rows(input int i);
    logic [SYM_W-1:0][OMEGA_W-1:0] rows;
    logic [7:0] column;
    for (int m = 0; m < RS_T; m++) begin
      for (int a = 0; a < SYM_W; a++) begin
        column = gf_mul(POWER[(i*(m+RS_PAR))%RS_N], 8'(1 << a));
        for (int b = 0; b < SYM_W; b++) rows[b][SYM_W*m+a] = column[b];
      end
    end
    return rows;
  endfunction

  function automatic logic [LAMBDA_N-1:0][7:0] lambda_steps();
    logic [LAMBDA_N-1:0][7:0] steps;
    for (int k = 0; k < LAMBDA_N; k++) steps[k] = POWER[(POS*k)%RS_N];
    return steps;
  endfunction

  function automatic logic [RS_T-1:0][7:0] omega_steps();
    logic [RS_T-1:0][7:0] steps;
    for (int m = 0; m < RS_T; m++) steps[m] = POWER[(POS*(m+RS_PAR))%RS_N];
    return steps;
  endfunction
  /* verilator coverage_on */

  localparam logic [255:0][7:0] INVERSE = inverse_table();
  localparam logic [LAMBDA_N-1:0][7:0] LAMBDA_STEP = lambda_steps();
  localparam logic [RS_T-1:0][7:0] OMEGA_STEP = omega_steps();

  // CODEWORD FACTS
  // Travel down the pipeline with every group so that the next codeword can
  // load while the last groups of this one are still in flight.
  typedef struct packed {
    logic             ok;          // framed and deg lambda = L
    logic [4:0]       degree;
    logic [POS_W-1:0] symbols;     // transmitted symbols S + 32
    logic [POS_W-1:0] pad_symbol;  // last data symbol, S - 1
    logic [7:0]       pad_mask;    // its bits that are padding
    logic [SEQ_W-1:0] seq;
  } facts_t;

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    facts_t             facts;
  } token_t;

  logic [4:0] degree;
  logic [POS_W-1:0] data_symbols;
  logic [3:0] pad_bits;
  facts_t facts_in;

  always_comb begin
    degree = '0;
    for (int k = 1; k < LAMBDA_N; k++) if (i_lambda[k] != 8'h00) degree = 5'(k);
  end

  // S = ceil(65k / 8) = 8k + ceil(k / 8), padding roundup8(k) - k
  assign data_symbols = POS_W'(i_data_blocks) * POS_W'(8) + ((POS_W'(i_data_blocks) + POS_W'(7)) >> 3);
  assign pad_bits = 4'((((POS_W'(i_data_blocks) + POS_W'(7)) >> 3) << 3) - POS_W'(i_data_blocks));

  always_comb begin
    facts_in.ok = i_frame_ok && 6'(degree) == i_order;
    facts_in.degree = degree;
    facts_in.symbols = data_symbols + POS_W'(RS_PAR);
    facts_in.pad_symbol = data_symbols - 1'b1;
    facts_in.pad_mask = ~(8'hFF >> pad_bits);
    facts_in.seq = i_seq;
  end

  // SEARCH REGISTERS
  // Group c tests transmitted symbols u = 16c + i at X^-1 = alpha^u, holding
  // lambda_k alpha^(16 c k) and omega_m alpha^(16 c (m + 2t)).
  logic [LAMBDA_N-1:0][7:0] lambda_r;
  logic [RS_T-1:0][7:0] omega_r;
  token_t scan_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      lambda_r <= i_lambda;
      omega_r  <= i_omega;
    end else if (scan_r.valid) begin
      for (int k = 0; k < LAMBDA_N; k++) lambda_r[k] <= gf_mul(lambda_r[k], LAMBDA_STEP[k]);
      for (int m = 0; m < RS_T; m++) omega_r[m] <= gf_mul(omega_r[m], OMEGA_STEP[m]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r <= '0;
    end else if (i_start) begin
      scan_r.valid <= 1'b1;
      scan_r.group <= '0;
      scan_r.facts <= facts_in;
    end else if (scan_r.valid) begin
      scan_r.valid <= scan_r.group != GROUP_W'(GROUPS - 1);
      scan_r.group <= scan_r.group + 1'b1;
    end
  end

  // EVALUATION
  logic [POS-1:0][7:0] even_sum;
  logic [POS-1:0][7:0] odd_sum;
  logic [POS-1:0][7:0] omega_sum;
  logic [POS-1:0][7:0] even_r;
  logic [POS-1:0][7:0] odd_r;
  logic [POS-1:0][7:0] omega_eval_r;
  token_t eval_r;

  for (genvar i = 0; i < POS; i++) begin : g_position
    localparam logic [SYM_W-1:0][LAMBDA_W-1:0] EVEN_ROWS = lambda_rows(i, 1'b0);
    localparam logic [SYM_W-1:0][LAMBDA_W-1:0] ODD_ROWS = lambda_rows(i, 1'b1);
    localparam logic [SYM_W-1:0][OMEGA_W-1:0] OMEGA_ROWS = omega_rows(i);

    always_comb begin
      for (int b = 0; b < SYM_W; b++) begin
        even_sum[i][b]  = ^(lambda_r & EVEN_ROWS[b]);
        odd_sum[i][b]   = ^(lambda_r & ODD_ROWS[b]);
        omega_sum[i][b] = ^(omega_r & OMEGA_ROWS[b]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    even_r <= even_sum;
    odd_r <= odd_sum;
    omega_eval_r <= omega_sum;
    eval_r.group <= scan_r.group;
    eval_r.facts <= scan_r.facts;
    if (!i_rst_n) eval_r.valid <= 1'b0;
    else eval_r.valid <= scan_r.valid;
  end

  // ROOTS AND INVERSES
  // Lambda(X^-1) = 0 marks a root, and lambda_odd(X^-1) = X^-1 lambda'(X^-1).
  logic [POS-1:0] root_r;
  logic [POS-1:0][7:0] inverse_r;
  logic [POS-1:0][7:0] omega_hold_r;
  token_t inv_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < POS; i++) begin
      inverse_r[i] <= INVERSE[odd_r[i]];
      if (!i_rst_n) root_r[i] <= 1'b0;
      else root_r[i] <= even_r[i] == odd_r[i];
    end
    omega_hold_r <= omega_eval_r;
    inv_r.group  <= eval_r.group;
    inv_r.facts  <= eval_r.facts;
    if (!i_rst_n) inv_r.valid <= 1'b0;
    else inv_r.valid <= eval_r.valid;
  end

  // ERROR VALUES
  logic [POS-1:0][7:0] err;
  logic [POS-1:0] counted;
  logic [POS-1:0] pad_hit;
  logic [POS_W-1:0] position;

  always_comb begin
    for (int i = 0; i < POS; i++) begin
      position = POS_W'({inv_r.group, 4'(i)});
      err[i] = root_r[i] ? gf_mul(omega_hold_r[i], inverse_r[i]) : 8'h00;
      counted[i] = root_r[i] && position < inv_r.facts.symbols;
      pad_hit[i] = position == inv_r.facts.pad_symbol && (err[i] & inv_r.facts.pad_mask) != 8'h00;
    end
  end

  assign o_err_valid = inv_r.valid;
  assign o_err_group = inv_r.group;
  assign o_err = err;

  // ROOT COUNT AND VERDICT
  logic [POS_W-1:0] roots_r;
  logic pad_error_r;
  logic [POS_W-1:0] roots_now;
  logic pad_error_now;
  logic last_group;
  logic dec_valid_r;
  logic pass_r;
  logic [4:0] symbols_r;
  logic [SEQ_W-1:0] seq_r;

  always_comb begin
    roots_now = (inv_r.group == '0) ? '0 : roots_r;
    for (int i = 0; i < POS; i++) roots_now = roots_now + POS_W'(counted[i]);
    pad_error_now = (inv_r.group != '0 && pad_error_r) || |pad_hit;
  end

  assign last_group = inv_r.valid && inv_r.group == GROUP_W'(GROUPS - 1);

  always_ff @(posedge i_clk) begin
    if (inv_r.valid) begin
      roots_r <= roots_now;
      pad_error_r <= pad_error_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      pass_r      <= 1'b0;
      symbols_r   <= '0;
      seq_r       <= '0;
    end else begin
      dec_valid_r <= last_group;
      if (last_group) begin
        pass_r <= inv_r.facts.ok && !pad_error_now && roots_now == POS_W'(inv_r.facts.degree);
        symbols_r <= inv_r.facts.degree;
        seq_r <= inv_r.facts.seq;
      end
    end
  end

  assign o_dec_valid = dec_valid_r;
  assign o_pass = pass_r;
  assign o_symbols = symbols_r;
  assign o_seq = seq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !scan_r.valid)
  else $error("bat_us_fec_chien: start while the search is running");

  logic [GROUP_W-1:0] group_next_r;

  always_ff @(posedge i_clk) group_next_r <= inv_r.group + 1'b1;

  a_groups_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inv_r.valid && !last_group |=> inv_r.valid && inv_r.group == group_next_r)
  else $error("bat_us_fec_chien: group sequence broken");

  // A locator of degree L with L roots gives a nonzero value at every one
  logic zero_value_r;
  logic zero_value_now;

  always_comb begin
    zero_value_now = inv_r.group != '0 && zero_value_r;
    for (int i = 0; i < POS; i++)
    zero_value_now = zero_value_now || (counted[i] && err[i] == 8'h00);
  end

  always_ff @(posedge i_clk) begin
    if (inv_r.valid) zero_value_r <= zero_value_now;
  end

  a_pass_values_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_group && inv_r.facts.ok && !pad_error_now && roots_now == POS_W'(inv_r.facts.degree)
      |-> !zero_value_now)
  else $error("bat_us_fec_chien: passing codeword with a zero error value");
`endif

endmodule
