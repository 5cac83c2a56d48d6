// RS(255,239) block syndromes by Horner's rule, up to two bytes a cycle.
module bat_us1g_fec_syn
  import bat_pkg::*;
  import bat_us1g_fec_pkg::*;
#(
    parameter int TAG_W = 11
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [      1:0]      i_valid,  // slot 0 holds the earlier byte
    input logic [      1:0][7:0] i_data,
    input logic                  i_start,  // the first byte of the cycle opens a block
    input logic                  i_last,   // the last byte of the cycle ends it
    input logic [TAG_W-1:0]      i_tag,    // with i_start

    output logic                       o_valid,   // one cycle, the block is complete
    output us1g_syn_t                  o_syn,
    output logic      [US1G_LEN_W-1:0] o_length,  // data bytes k
    output logic      [     TAG_W-1:0] o_tag
);

  localparam int COUNT_W = 9;  // block bytes, up to 255
  localparam logic [RS_N-1:0][7:0] POWER = gf_power_table();

  // HORNER STEPS
  // Leading zeros of a shortened block add nothing, so every block starts
  // from zero and transmitted byte u ends up weighted alpha^(j (k + 15 - u)).
  us1g_syn_t base;
  us1g_syn_t first;
  us1g_syn_t syn_nxt;
  us1g_syn_t syn_r;

  always_comb begin
    for (int j = 0; j < US1G_RS_PAR; j++) begin
      base[j] = i_start ? 8'h00 : syn_r[j];
      first[j] = i_valid[0] ? gf_mul(base[j], POWER[j]) ^ i_data[0] : base[j];
      syn_nxt[j] = i_valid[1] ? gf_mul(first[j], POWER[j]) ^ i_data[1] : first[j];
    end
  end

  // BLOCK LENGTH AND TAG
  logic take;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [TAG_W-1:0] tag_r;
  logic done_r;

  assign take = |i_valid;
  assign count_nxt = (i_start ? '0 : count_r) + COUNT_W'(i_valid[0]) + COUNT_W'(i_valid[1]);

  always_ff @(posedge i_clk) begin
    if (take) begin
      syn_r   <= syn_nxt;
      count_r <= count_nxt;
    end
    if (take && i_start) tag_r <= i_tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_r <= 1'b0;
    else done_r <= take && i_last;
  end

  assign o_valid  = done_r;
  assign o_syn    = syn_r;
  assign o_length = US1G_LEN_W'(count_r - COUNT_W'(US1G_RS_PAR));
  assign o_tag    = tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else if (take) open_r <= !i_last;
  end

  a_marker_with_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start || i_last) |-> take)
  else $error("bat_us1g_fec_syn: block marker without a byte");

  a_start_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && i_start |-> !open_r)
  else $error("bat_us1g_fec_syn: block opened before the last one ended");

  a_byte_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && !i_start |-> open_r)
  else $error("bat_us1g_fec_syn: byte outside a block");

  a_length_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && i_last |-> count_nxt > COUNT_W'(US1G_RS_PAR) && count_nxt <= COUNT_W'(US1G_RS_K + US1G_RS_PAR))
  else $error("bat_us1g_fec_syn: block of %0d bytes", count_nxt);
`endif

endmodule
