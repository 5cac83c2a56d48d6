// Chien search over the transmitted bytes of a block, 8 positions a cycle, then Forney.
module bat_us1g_fec_chien
  import bat_pkg::*;
  import bat_us1g_fec_pkg::*;
#(
    parameter int TAG_W = US1G_TAG_W
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  us1g_locator_t                    i_locator,
    input  us1g_evaluator_t                  i_evaluator,
    input  logic            [           4:0] i_order,
    input  logic            [US1G_LEN_W-1:0] i_length,
    input  logic            [     TAG_W-1:0] i_tag,
    output logic                             o_ready,

    output logic                   o_valid,  // one cycle, the record is handed over
    output us1g_corr_t             o_corr,
    output logic       [TAG_W-1:0] o_tag,
    input  logic                   i_ready   // the correction store can take it
);

  localparam int POS = 8;  // positions per cycle
  localparam int TERMS = US1G_RS_T + 1;
  localparam int GROUP_W = US1G_LEN_W - $clog2(POS);
  localparam int PLACE_W = 5;  // roots so far, past 8 only for a broken locator
  localparam logic [RS_N-1:0][7:0] POWER = gf_power_table();
  localparam logic [255:0][7:0] INVERSE = gf_inverse_table();

  typedef enum logic [2:0] {
    CH_IDLE,
    CH_SEARCH,
    CH_VERDICT,
    CH_FORNEY,   // one root a cycle
    CH_FINISH
  } state_e;

  // A root at X^-1 = alpha^-e, the byte whose term is x^e
  typedef struct packed {
    logic [US1G_LEN_W-1:0] exponent;
    logic [7:0]            numerator;  // evaluator at X^-1
    logic [7:0]            odd;        // odd terms of the locator at X^-1
  } root_t;

  // CONSTANT TABLES
  /* verilator coverage_off */
  // Position i of a group is tested at alpha^-i times the group's point
  function automatic logic [POS-1:0][TERMS-1:0][7:0] point_table();
    logic [POS-1:0][TERMS-1:0][7:0] point;
    for (int i = 0; i < POS; i++) begin
      for (int j = 0; j < TERMS; j++) point[i][j] = POWER[(RS_N-(i*j)%RS_N)%RS_N];
    end
    return point;
  endfunction

  function automatic logic [TERMS-1:0][7:0] step_table();
    logic [TERMS-1:0][7:0] step;
    for (int j = 0; j < TERMS; j++) step[j] = POWER[(RS_N-(POS*j)%RS_N)%RS_N];
    return step;
  endfunction
  /* verilator coverage_on */

  localparam logic [POS-1:0][TERMS-1:0][7:0] POINT = point_table();
  localparam logic [TERMS-1:0][7:0] STEP = step_table();

  state_e state_r;
  logic   take;

  assign take = state_r == CH_IDLE && i_valid;

  // CODEWORD FACTS
  logic [3:0] degree;
  logic [3:0] degree_r;
  logic [4:0] order_r;
  logic [US1G_LEN_W-1:0] top_r;  // degree of the first transmitted byte, k + 15
  logic [TAG_W-1:0] tag_r;

  always_comb begin
    degree = '0;
    for (int j = 1; j < TERMS; j++) if (i_locator[j] != 8'h00) degree = 4'(j);
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      degree_r <= degree;
      order_r  <= i_order;
      top_r    <= i_length + US1G_LEN_W'(US1G_RS_PAR - 1);
      tag_r    <= i_tag;
    end
  end

  // SEARCH
  // Group g holds locator_j alpha^(-8 g j), and its position i is the byte of
  // degree 8g + i, which is transmitted byte k + 15 - 8g - i.
  us1g_locator_t locator_r;
  us1g_evaluator_t evaluator_r;
  logic [GROUP_W-1:0] group_r;
  logic [POS-1:0][7:0] even_sum;
  logic [POS-1:0][7:0] odd_sum;
  logic [POS-1:0][7:0] numerator_sum;
  logic [POS-1:0] root;

  always_ff @(posedge i_clk) begin
    if (take) begin
      locator_r <= i_locator;
      evaluator_r <= i_evaluator;
      group_r <= '0;
    end else if (state_r == CH_SEARCH) begin
      for (int j = 0; j < TERMS; j++) locator_r[j] <= gf_mul(locator_r[j], STEP[j]);
      for (int j = 0; j < US1G_RS_T; j++) evaluator_r[j] <= gf_mul(evaluator_r[j], STEP[j]);
      group_r <= group_r + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < POS; i++) begin
      even_sum[i] = 8'h00;
      odd_sum[i] = 8'h00;
      numerator_sum[i] = 8'h00;
      for (int j = 0; j < TERMS; j++) begin
        if (j % 2 == 0) even_sum[i] ^= gf_mul(locator_r[j], POINT[i][j]);
        else odd_sum[i] ^= gf_mul(locator_r[j], POINT[i][j]);
      end
      for (int j = 0; j < US1G_RS_T; j++) numerator_sum[i] ^= gf_mul(evaluator_r[j], POINT[i][j]);
      root[i] = even_sum[i] == odd_sum[i] && {group_r, 3'(i)} <= top_r;
    end
  end

  // ROOT LIST
  // Roots arrive in rising degree, so falling byte offset. Each goes to the
  // next free entry of the list.
  root_t [US1G_RS_T-1:0] list_r;
  logic [PLACE_W-1:0] count_r;
  logic [POS-1:0][PLACE_W-1:0] place;
  logic [PLACE_W-1:0] count_nxt;

  always_comb begin
    count_nxt = count_r;
    for (int i = 0; i < POS; i++) begin
      place[i]  = count_nxt;
      count_nxt = count_nxt + PLACE_W'(root[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      count_r <= '0;
    end else if (state_r == CH_SEARCH) begin
      count_r <= count_nxt;
      for (int i = 0; i < POS; i++) begin
        if (root[i] && place[i] < PLACE_W'(US1G_RS_T)) begin
          list_r[place[i][2:0]].exponent <= {group_r, 3'(i)};
          list_r[place[i][2:0]].numerator <= numerator_sum[i];
          list_r[place[i][2:0]].odd <= odd_sum[i];
        end
      end
    end else if (state_r == CH_FORNEY) begin
      list_r <= {root_t'('0), list_r[US1G_RS_T-1:1]};
    end
  end

  // VERDICT
  // A root count equal to the locator degree and to L means that every root
  // lies in a transmitted byte, because only those positions are searched.
  logic pass;
  us1g_verdict_e verdict_r;

  assign pass = count_r == PLACE_W'(degree_r) && order_r == 5'(degree_r);

  always_ff @(posedge i_clk) begin
    if (state_r == CH_VERDICT) begin
      if (!pass) verdict_r <= US1G_CW_FAIL;
      else if (count_r == '0) verdict_r <= US1G_CW_OK;
      else verdict_r <= US1G_CW_CORR;
    end
  end

  // FORNEY
  // The error value is omega(X^-1) / lambda_odd(X^-1), because the roots
  // start at alpha^0. The list is taken in falling offset and shifted in from
  // the bottom, so entry 0 ends with the lowest offset.
  logic [US1G_RS_T-1:0][US1G_LEN_W-1:0] position_r;
  logic [US1G_RS_T-1:0][7:0] value_r;
  logic [US1G_LEN_W-1:0] position_new;
  logic [7:0] value_new;
  logic [2:0] step_r;

  assign position_new = top_r - list_r[0].exponent;
  assign value_new = gf_mul(list_r[0].numerator, INVERSE[list_r[0].odd]);

  always_ff @(posedge i_clk) begin
    if (take) begin
      position_r <= '0;
      value_r <= '0;
    end else if (state_r == CH_FORNEY) begin
      position_r <= {position_r[US1G_RS_T-2:0], position_new};
      value_r <= {value_r[US1G_RS_T-2:0], value_new};
    end
  end

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CH_IDLE;
      step_r  <= '0;
    end else begin
      case (state_r)
        CH_IDLE:   if (take) state_r <= CH_SEARCH;
        CH_SEARCH: if (group_r == GROUP_W'(top_r >> 3)) state_r <= CH_VERDICT;
        CH_VERDICT: begin
          state_r <= pass && count_r != '0 ? CH_FORNEY : CH_FINISH;
          step_r  <= '0;
        end
        CH_FORNEY: begin
          if (PLACE_W'(step_r) + 1'b1 == count_r) state_r <= CH_FINISH;
          step_r <= step_r + 1'b1;
        end
        CH_FINISH: if (i_ready) state_r <= CH_IDLE;
        default:   state_r <= CH_IDLE;
      endcase
    end
  end

  assign o_ready = state_r == CH_IDLE;
  assign o_valid = state_r == CH_FINISH && i_ready;
  assign o_corr.verdict = verdict_r;
  assign o_corr.count = verdict_r == US1G_CW_CORR ? count_r[3:0] : 4'd0;
  assign o_corr.position = position_r;
  assign o_corr.value = value_r;
  assign o_tag = tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [5:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || take) busy_r <= '0;
    else if (state_r != CH_IDLE && state_r != CH_FINISH) busy_r <= busy_r + 1'b1;
  end

  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != CH_IDLE |-> busy_r < 6'(US1G_STAGE_CYCLES))
  else $error("bat_us1g_fec_chien: codeword took more than %0d cycles", US1G_STAGE_CYCLES);

  // A locator of degree L with L roots gives a nonzero value at every one
  a_value_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CH_FORNEY |-> value_new != 8'h00)
  else $error("bat_us1g_fec_chien: passing codeword with a zero error value");

  a_roots_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CH_VERDICT |-> count_r <= PLACE_W'(US1G_RS_T))
  else $error("bat_us1g_fec_chien: %0d roots of a locator of degree %0d", count_r, degree_r);
`endif

endmodule
