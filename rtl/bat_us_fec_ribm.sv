// Inversionless Berlekamp-Massey solver (riBM), two iterations per cycle.
module bat_us_fec_ribm
  import bat_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_start,  // i_syn is final
    input logic [RS_PAR-1:0][7:0] i_syn,

    output logic                 o_valid,   // outputs hold the solution from here on
    output logic [  RS_T:0][7:0] o_lambda,  // error locator, scaled
    output logic [RS_T-1:0][7:0] o_omega,   // high half of lambda(x) S(x), same scale
    output logic [     5:0]      o_order    // LFSR length L
);

  localparam int SYM_W = 8;
  localparam int CELLS = 3 * RS_T + 1;
  localparam int STEPS = RS_PAR / 2;  // cycles for 2t iterations
  localparam int STEP_W = $clog2(STEPS);
  localparam int K_W = 7;  // k runs from -(2t+1) to 2t

  typedef struct packed {
    logic [CELLS-1:0][7:0] delta;
    logic [CELLS-1:0][7:0] theta;
    logic [7:0]            gamma;
    logic signed [K_W-1:0] k;
  } solver_t;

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

  // One riBM iteration over every cell
  function automatic solver_t iterate(input solver_t now);
    solver_t next;
    logic [7:0] above;
    logic [7:0] d0;
    d0 = now.delta[0];
    for (int i = 0; i < CELLS; i++) begin
      above = (i + 1 < CELLS) ? now.delta[i+1] : 8'h00;
      next.delta[i] = gf_mul(now.gamma, above) ^ gf_mul(d0, now.theta[i]);
    end
    if (d0 != 8'h00 && now.k >= 0) begin
      for (int i = 0; i < CELLS; i++) next.theta[i] = (i + 1 < CELLS) ? now.delta[i+1] : 8'h00;
      next.gamma = d0;
      next.k = -now.k - K_W'(1);
    end else begin
      next.theta = now.theta;
      next.gamma = now.gamma;
      next.k = now.k + K_W'(1);
    end
    return next;
  endfunction

  // INITIAL STATE
  solver_t seed;

  always_comb begin
    seed.delta = '0;
    for (int i = 0; i < RS_PAR; i++) seed.delta[i] = i_syn[i];
    seed.delta[CELLS-1] = 8'h01;
    seed.theta = seed.delta;
    seed.gamma = 8'h01;
    seed.k = '0;
  end

  // ITERATIONS
  solver_t state_r;
  solver_t state_in;
  solver_t state_nxt;
  logic run_r;
  logic [STEP_W-1:0] step_r;
  logic done_r;

  assign state_in  = i_start ? seed : state_r;
  assign state_nxt = iterate(iterate(state_in));

  always_ff @(posedge i_clk) begin
    if (i_start || run_r) state_r <= state_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= 1'b0;
      step_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= run_r && step_r == STEP_W'(STEPS - 1);
      if (i_start) begin
        run_r  <= 1'b1;
        step_r <= STEP_W'(1);
      end else if (run_r) begin
        run_r  <= step_r != STEP_W'(STEPS - 1);
        step_r <= step_r + 1'b1;
      end
    end
  end

  // SOLUTION
  logic signed [K_W:0] twice_order;

  assign twice_order = (K_W + 1)'(RS_PAR) - (K_W + 1)'(state_r.k);
  assign o_valid = done_r;
  assign o_order = 6'(twice_order >>> 1);

  always_comb begin
    for (int i = 0; i <= RS_T; i++) o_lambda[i] = state_r.delta[RS_T+i];
    for (int i = 0; i < RS_T; i++) o_omega[i] = state_r.delta[i];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r)
  else $error("bat_us_fec_ribm: start while the solver is running");

  a_gamma_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r |-> state_r.gamma != 8'h00)
  else $error("bat_us_fec_ribm: gamma reached zero");

  a_order_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> !twice_order[0])
  else $error("bat_us_fec_ribm: odd 2L after 2t iterations");
`endif

endmodule
