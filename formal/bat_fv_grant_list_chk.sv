// Expected-arrival list pointers and counts, one entry per append and pop.
module bat_fv_grant_list_chk
  import bat_pkg::*;
#(
    localparam int IDX_W = $clog2(WIN_LIST_DEPTH),
    localparam int CNT_W = $clog2(WIN_LIST_DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [IDX_W-1:0] tail_r,
    input logic [IDX_W-1:0] head_r,
    input logic [IDX_W-1:0] rd_ptr_r,
    input logic [CNT_W-1:0] count_r,
    input logic [CNT_W-1:0] unread_r,
    input logic             rd_pending_r,
    input logic             out_valid_r
);

  logic count_range;
  logic count_split;
  logic pointers;

  // An entry is unread in the RAM, being read, or at the head
  always_comb begin
    count_range = count_r <= CNT_W'(WIN_LIST_DEPTH) && !(rd_pending_r && out_valid_r);
    count_split = (CNT_W + 1)'(count_r)
        == (CNT_W + 1)'(unread_r) + (CNT_W + 1)'(rd_pending_r) + (CNT_W + 1)'(out_valid_r);
    pointers = tail_r - head_r == IDX_W'(count_r)
        && rd_ptr_r - head_r == IDX_W'(rd_pending_r) + IDX_W'(out_valid_r);
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_count_range : assert (count_range);
      a_count_split : assert (count_split);
      a_pointers : assert (pointers);
    end
  end
`else
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_range)
  else $error("list check: count %0d out of range", count_r);

  a_count_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_split)
  else $error("list check: count %0d, unread %0d", count_r, unread_r);

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pointers)
  else $error("list check: pointers disagree with the count");
`endif

endmodule
