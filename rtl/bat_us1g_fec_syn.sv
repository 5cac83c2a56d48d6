// RS(255,239) syndromes of a block's 16 check bytes by Horner's rule, up to two a cycle.
module bat_us1g_fec_syn
  import bat_pkg::*;
  import bat_us1g_fec_pkg::*;
#(
    parameter int TAG_W = US1G_TAG_W
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic [           1:0]      i_valid,   // slot 0 holds the earlier byte
    input logic [           1:0][7:0] i_data,
    input logic                       i_start,   // the first byte of the cycle opens a block
    input logic                       i_last,    // the last byte of the cycle ends it
    input logic [US1G_LEN_W-1:0]      i_length,  // with i_start
    input logic [     TAG_W-1:0]      i_tag,     // with i_start
    input logic                       i_abort,   // drops the open run

    output logic                       o_valid,   // one cycle, the block is complete
    output us1g_syn_t                  o_syn,
    output logic      [US1G_LEN_W-1:0] o_length,  // data bytes k
    output logic      [     TAG_W-1:0] o_tag
);

  localparam logic [RS_N-1:0][7:0] POWER = gf_power_table();

  // HORNER STEPS
  // The check bytes are the remainder of the received block by the
  // generator, first byte at x^15, so their syndromes are the block's.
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

  // LENGTH AND TAG
  logic take;
  logic [US1G_LEN_W-1:0] length_r;
  logic [TAG_W-1:0] tag_r;
  logic done_r;

  assign take = |i_valid;

  always_ff @(posedge i_clk) begin
    if (i_abort) syn_r <= '0;
    else if (take) syn_r <= syn_nxt;
    if (take && i_start) begin
      length_r <= i_length;
      tag_r <= i_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_r <= 1'b0;
    else done_r <= take && i_last;
  end

  assign o_valid  = done_r;
  assign o_syn    = syn_r;
  assign o_length = length_r;
  assign o_tag    = tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int COUNT_W = 5;

  logic open_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  assign count_nxt = (i_start ? '0 : count_r) + COUNT_W'(i_valid[0]) + COUNT_W'(i_valid[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      open_r  <= 1'b0;
      count_r <= '0;
    end else if (take) begin
      open_r  <= !i_last;
      count_r <= count_nxt;
    end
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

  a_abort_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> !take && open_r)
  else $error("bat_us1g_fec_syn: abort with a byte or without an open run");

  a_run_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_last ? count_nxt == COUNT_W'(US1G_RS_PAR) : count_nxt < COUNT_W'(US1G_RS_PAR)))
  else $error("bat_us1g_fec_syn: run of %0d check bytes", count_nxt);

  a_length_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && i_start |-> i_length != '0 && i_length <= US1G_LEN_W'(US1G_RS_K))
  else $error("bat_us1g_fec_syn: block of %0d data bytes", i_length);
`endif

endmodule
