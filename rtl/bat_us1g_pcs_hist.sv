// Code-group history and start and end patterns of the 1.25 Gb/s receiver.
module bat_us1g_pcs_hist
  import bat_pkg::*;
  import bat_us1g_pkg::*;
#(
    parameter int HIST = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input us1g_dec_t [CG_PER_CYCLE-1:0] i_dec,
    input logic      [             1:0] i_count, // code-groups in i_dec

    output us1g_dec_t [HIST-1:0] o_hist,    // group 0 the newest
    output logic      [HIST-1:0] o_plain,   // a plain start begins here
    output logic      [HIST-1:0] o_fec,     // an FEC start begins here
    output logic      [HIST-1:0] o_term,    // /T/ /R/ within the tolerance begins here
    output logic      [HIST-1:0] o_follows  // the next code-group is held and in the same burst
);

  // HISTORY
  // The pattern flags are worked out as the code-groups enter and shift with
  // them, so that the delineation reads them from flops.
  us1g_dec_t [HIST-1:0] hist_r;
  us1g_dec_t [HIST-1:0] hist_nxt;

  always_comb begin
    case (i_count)
      2'd2: hist_nxt = {hist_r[HIST-3:0], i_dec[0], i_dec[1]};
      2'd1: hist_nxt = {hist_r[HIST-2:0], i_dec[0]};
      default: hist_nxt = hist_r;
    endcase
  end

  // START AND END PATTERNS
  // A start needs its four followers in the history and in its own burst
  logic [HIST-1:0] plain_nxt;
  logic [HIST-1:0] fec_nxt;
  logic [HIST-1:0] term_nxt;
  logic [HIST-1:0] follows_nxt;  // the next code-group is in the history and the same burst

  always_comb begin
    logic [5:0] sum_plain;
    logic [5:0] sum_fec;
    logic [5:0] tail;
    logic       same;
    plain_nxt   = '0;
    fec_nxt     = '0;
    term_nxt    = '0;
    follows_nxt = '0;
    for (int p = 1; p < HIST; p++) begin
      follows_nxt[p] = hist_nxt[p].valid && hist_nxt[p-1].valid
          && hist_nxt[p-1].burst == hist_nxt[p].burst;
    end
    for (int p = 4; p < HIST; p++) begin
      same = follows_nxt[p] && follows_nxt[p-1] && follows_nxt[p-2] && follows_nxt[p-3];
      tail = 6'(hist_nxt[p-1].d_d212) + 6'(hist_nxt[p-2].d_d216) + 6'(hist_nxt[p-3].d_d212)
          + 6'(hist_nxt[p-4].d_d212);
      sum_plain = 6'(hist_nxt[p].d_start) + tail;
      sum_fec = 6'(hist_nxt[p].d_fstart) + tail;
      plain_nxt[p] = same && hist_nxt[p].even && sum_plain <= 6'(START_TOL);
      fec_nxt[p] = same && hist_nxt[p].even && sum_fec <= 6'(START_TOL);
    end
    for (int p = 1; p < HIST; p++) begin
      term_nxt[p] = follows_nxt[p]
          && (3'(hist_nxt[p].d_term_n) + 3'(hist_nxt[p-1].d_ext_n) <= 3'(END_TOL)
          || 3'(hist_nxt[p].d_term_p) + 3'(hist_nxt[p-1].d_ext_p) <= 3'(END_TOL));
    end
  end

  logic [HIST-1:0] plain_at;
  logic [HIST-1:0] fec_at;
  logic [HIST-1:0] term_at;
  logic [HIST-1:0] follows;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r   <= '0;
      plain_at <= '0;
      fec_at   <= '0;
      term_at  <= '0;
      follows  <= '0;
    end else begin
      hist_r   <= hist_nxt;
      plain_at <= plain_nxt;
      fec_at   <= fec_nxt;
      term_at  <= term_nxt;
      follows  <= follows_nxt;
    end
  end

  assign o_hist = hist_r;
  assign o_plain = plain_at;
  assign o_fec = fec_at;
  assign o_term = term_at;
  assign o_follows = follows;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_count != 2'd0 |-> i_dec[0].valid && (i_count == 2'd1 || i_dec[1].valid))
  else $error("bat_us1g_pcs_hist: a code-group counted but not taken");
`endif

endmodule
