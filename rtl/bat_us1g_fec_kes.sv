// Inversionless Berlekamp-Massey solver for t = 8, one iteration in two cycles.
module bat_us1g_fec_kes
  import bat_pkg::*;
  import bat_us1g_fec_pkg::*;
#(
    parameter int TAG_W = US1G_TAG_W
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  us1g_syn_t                  i_syn,
    input  logic      [US1G_LEN_W-1:0] i_length,
    input  logic      [     TAG_W-1:0] i_tag,
    output logic                       o_ready,

    output logic                             o_valid,
    output us1g_locator_t                    o_locator,    // scaled, [0] nonzero
    output us1g_evaluator_t                  o_evaluator,  // locator times S(x) mod x^8, same scale
    output logic            [           4:0] o_order,      // LFSR length L
    output logic            [US1G_LEN_W-1:0] o_length,
    output logic            [     TAG_W-1:0] o_tag,
    input  logic                             i_ready
);

  localparam int TERMS = US1G_RS_T + 1;
  localparam int STEP_W = 4;
  localparam int PACE_W = $clog2(US1G_STAGE_CYCLES);

  typedef enum logic [2:0] {
    KS_IDLE,
    KS_DELTA,   // discrepancy of iteration r
    KS_UPDATE,  // locator and prior of iteration r
    KS_OMEGA,   // evaluator coefficient i
    KS_DONE
  } state_e;

  state_e state_r;
  logic [STEP_W-1:0] step_r;
  logic take;

  // The locator and prior keep only the terms up to x^8. Higher terms can be
  // nonzero only once L passes 8, and stage 2 fails such a codeword anyway.
  us1g_locator_t locator_r;
  us1g_locator_t prior_r;  // B(x)
  logic [7:0] gamma_r;
  logic [7:0] delta_r;
  logic [4:0] order_r;
  us1g_locator_t window_r;  // [j] = S(r - j), zero below S(0)
  us1g_syn_t ring_r;  // S(r + 1) at [0]
  us1g_evaluator_t evaluator_r;
  logic [US1G_LEN_W-1:0] length_r;
  logic [TAG_W-1:0] tag_r;

  assign take = o_ready && i_valid;

  // MULTIPLIERS
  // The discrepancy and evaluator products and the gamma products of the
  // update share one row of multipliers on the locator.
  us1g_locator_t scaled;
  us1g_locator_t shifted;
  logic [7:0] sum;

  always_comb begin
    sum = 8'h00;
    for (int j = 0; j < TERMS; j++) begin
      scaled[j]  = gf_mul(locator_r[j], state_r == KS_UPDATE ? gamma_r : window_r[j]);
      shifted[j] = j == 0 ? 8'h00 : gf_mul(delta_r, prior_r[j-1]);
      sum ^= scaled[j];
    end
  end

  // LENGTH CHANGE
  logic lengthen;

  assign lengthen = delta_r != 8'h00 && {order_r, 1'b0} <= 6'(step_r);

  // SOLVER
  always_ff @(posedge i_clk) begin
    case (state_r)
      KS_IDLE: begin
        if (take) begin
          locator_r <= us1g_locator_t'(8'h01);
          prior_r   <= us1g_locator_t'(8'h01);
          gamma_r   <= 8'h01;
          order_r   <= '0;
          window_r  <= us1g_locator_t'(i_syn[0]);
          for (int i = 0; i < US1G_RS_PAR; i++) ring_r[i] <= i_syn[(i+1)%US1G_RS_PAR];
          length_r <= i_length;
          tag_r <= i_tag;
        end
      end
      KS_DELTA: delta_r <= sum;
      KS_UPDATE: begin
        for (int j = 0; j < TERMS; j++) locator_r[j] <= scaled[j] ^ shifted[j];
        if (lengthen) begin
          prior_r <= locator_r;
          gamma_r <= delta_r;
          order_r <= 5'(step_r) + 5'd1 - order_r;
        end else begin
          prior_r <= {prior_r[US1G_RS_T-1:0], 8'h00};
        end
        // After the last iteration the window restarts at S(0) for the evaluator
        if (step_r == STEP_W'(US1G_RS_PAR - 1)) window_r <= us1g_locator_t'(ring_r[0]);
        else window_r <= {window_r[US1G_RS_T-1:0], ring_r[0]};
        ring_r <= {ring_r[0], ring_r[US1G_RS_PAR-1:1]};
      end
      KS_OMEGA: begin
        evaluator_r <= {sum, evaluator_r[US1G_RS_T-1:1]};
        window_r <= {window_r[US1G_RS_T-1:0], ring_r[0]};
        ring_r <= {ring_r[0], ring_r[US1G_RS_PAR-1:1]};
      end
      default:  ;
    endcase
  end

  // PACE
  // A codeword starts at most once in 48 cycles, also when the last one
  // finished sooner, because the correction store is sized for that pace.
  logic [PACE_W-1:0] pace_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pace_r <= '0;
    else if (take) pace_r <= PACE_W'(US1G_STAGE_CYCLES - 1);
    else if (pace_r != '0) pace_r <= pace_r - 1'b1;
  end

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= KS_IDLE;
      step_r  <= '0;
    end else begin
      case (state_r)
        KS_IDLE: begin
          if (take) begin
            state_r <= KS_DELTA;
            step_r  <= '0;
          end
        end
        KS_DELTA: state_r <= KS_UPDATE;
        KS_UPDATE: begin
          state_r <= step_r == STEP_W'(US1G_RS_PAR - 1) ? KS_OMEGA : KS_DELTA;
          step_r  <= step_r + 1'b1;
        end
        KS_OMEGA: begin
          if (step_r == STEP_W'(US1G_RS_T - 1)) state_r <= KS_DONE;
          step_r <= step_r + 1'b1;
        end
        KS_DONE:  if (i_ready) state_r <= KS_IDLE;
        default:  state_r <= KS_IDLE;
      endcase
    end
  end

  assign o_ready = state_r == KS_IDLE && pace_r == '0;
  assign o_valid = state_r == KS_DONE;
  assign o_locator = locator_r;
  assign o_evaluator = evaluator_r;
  assign o_order = order_r;
  assign o_length = length_r;
  assign o_tag = tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [5:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || take) busy_r <= '0;
    else if (state_r != KS_IDLE && state_r != KS_DONE) busy_r <= busy_r + 1'b1;
  end

  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != KS_IDLE |-> busy_r < 6'(US1G_STAGE_CYCLES))
  else $error("bat_us1g_fec_kes: codeword took more than %0d cycles", US1G_STAGE_CYCLES);

  a_pace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> !take [* US1G_STAGE_CYCLES - 1])
  else $error("bat_us1g_fec_kes: two codewords started within %0d cycles", US1G_STAGE_CYCLES);

  a_gamma_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {KS_DELTA, KS_UPDATE} |-> gamma_r != 8'h00)
  else $error("bat_us1g_fec_kes: gamma reached zero");

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_locator
  ) && $stable(
      o_evaluator
  ) && $stable(
      o_order
  ) && $stable(
      o_tag
  ))
  else $error("bat_us1g_fec_kes: solution changed before its transfer");
`endif

endmodule
