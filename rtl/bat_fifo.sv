// Flop FIFO with valid/ready on both sides.
module bat_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    // Set when the link is sized never to fill: an offer to a full FIFO is
    // then an error. Clear it where the writer may wait or drop on a full FIFO.
    parameter bit OVERFLOW_CHECK = 1'b1,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_ready,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_data,
    input  logic               i_ready,
    output logic [LEVEL_W-1:0] o_level
);

  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [LEVEL_W-1:0] level_r;
  logic push;
  logic pop;

  assign o_ready = level_r != LEVEL_W'(DEPTH);
  assign o_valid = level_r != '0;
  assign o_data = mem[rd_ptr_r];
  assign o_level = level_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (push) mem[wr_ptr_r] <= i_data;
  end

  // POINTERS AND LEVEL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
    end else begin
      if (push) wr_ptr_r <= (wr_ptr_r == PTR_LAST) ? '0 : wr_ptr_r + 1'b1;
      if (pop) rd_ptr_r <= (rd_ptr_r == PTR_LAST) ? '0 : rd_ptr_r + 1'b1;
      if (push && !pop) level_r <= level_r + 1'b1;
      else if (pop && !push) level_r <= level_r - 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(DEPTH))
  else $error("bat_fifo: level past DEPTH");

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> level_r < LEVEL_W'(DEPTH))
  else $error("bat_fifo: push into a full FIFO");

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> level_r > '0)
  else $error("bat_fifo: pop from an empty FIFO");

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (level_r == '0 || level_r == LEVEL_W'(DEPTH)) == (wr_ptr_r == rd_ptr_r))
  else $error("bat_fifo: pointers disagree with the level");

  a_handshake_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_ready}))
  else $error("bat_fifo: valid or ready unknown");

  if (OVERFLOW_CHECK) begin : g_overflow_check
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready)
    else $error("bat_fifo: entry offered to a full FIFO");
  end
`endif

endmodule
