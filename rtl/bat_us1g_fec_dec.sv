// RS(255,239) decoder core: syndromes, codeword queue, key equation, Chien and Forney.
module bat_us1g_fec_dec
  import bat_pkg::*;
  import bat_us1g_fec_pkg::*;
#(
    parameter int TAG_W = US1G_TAG_W
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic [           1:0]      i_valid,   // check bytes, slot 0 the earlier
    input logic [           1:0][7:0] i_data,
    input logic                       i_start,   // the first byte of the cycle opens a block
    input logic                       i_last,    // the last byte of the cycle ends it
    input logic [US1G_LEN_W-1:0]      i_length,  // k, with i_start
    input logic [     TAG_W-1:0]      i_tag,     // with i_start
    input logic                       i_abort,   // ends the open run without a block

    output logic o_valid,  // one cycle per block, the record is handed over
    output us1g_corr_t o_corr,
    output logic [TAG_W-1:0] o_tag,
    input logic i_ready,  // the correction store has room, else stage 2 waits
    output logic [$clog2(US1G_CW_QUEUE + 1)-1:0] o_queue_level
);

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [US1G_LEN_W-1:0] length;
    us1g_syn_t             syn;
  } entry_t;

  // SYNDROMES
  logic   syn_valid;
  entry_t syn_entry;

  bat_us1g_fec_syn #(
      .TAG_W(TAG_W)
  ) u_syn (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_data  (i_data),
      .i_start (i_start),
      .i_last  (i_last),
      .i_length(i_length),
      .i_tag   (i_tag),
      .i_abort (i_abort),
      .o_valid (syn_valid),
      .o_syn   (syn_entry.syn),
      .o_length(syn_entry.length),
      .o_tag   (syn_entry.tag)
  );

  // CODEWORD QUEUE
  logic   queue_ready;
  logic   queue_valid;
  entry_t queue_entry;
  logic   kes_ready;

  bat_fifo #(
      .WIDTH         ($bits(entry_t)),
      .DEPTH         (US1G_CW_QUEUE),
      .OVERFLOW_CHECK(1'b1)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(syn_valid),
      .i_data (syn_entry),
      .o_ready(queue_ready),
      .o_valid(queue_valid),
      .o_data (queue_entry),
      .i_ready(kes_ready),
      .o_level(o_queue_level)
  );

  // KEY EQUATION
  logic kes_valid;
  us1g_locator_t kes_locator;
  us1g_evaluator_t kes_evaluator;
  logic [4:0] kes_order;
  logic [US1G_LEN_W-1:0] kes_length;
  logic [TAG_W-1:0] kes_tag;
  logic chien_ready;

  bat_us1g_fec_kes #(
      .TAG_W(TAG_W)
  ) u_kes (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (queue_valid),
      .i_syn      (queue_entry.syn),
      .i_length   (queue_entry.length),
      .i_tag      (queue_entry.tag),
      .o_ready    (kes_ready),
      .o_valid    (kes_valid),
      .o_locator  (kes_locator),
      .o_evaluator(kes_evaluator),
      .o_order    (kes_order),
      .o_length   (kes_length),
      .o_tag      (kes_tag),
      .i_ready    (chien_ready)
  );

  // CHIEN AND FORNEY
  bat_us1g_fec_chien #(
      .TAG_W(TAG_W)
  ) u_chien (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (kes_valid),
      .i_locator  (kes_locator),
      .i_evaluator(kes_evaluator),
      .i_order    (kes_order),
      .i_length   (kes_length),
      .i_tag      (kes_tag),
      .o_ready    (chien_ready),
      .o_valid    (o_valid),
      .o_corr     (o_corr),
      .o_tag      (o_tag),
      .i_ready    (i_ready)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The line can never bring more, so a full queue is a fault
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_queue_level <= $bits(
      o_queue_level
  )'(US1G_CW_QUEUE - 1))
  else $error("bat_us1g_fec_dec: codeword queue at %0d", o_queue_level);

  a_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) syn_valid |-> queue_ready)
  else $error("bat_us1g_fec_dec: block found the codeword queue full");
`endif

endmodule
