// Expected-arrival list: placed windows in time order, popped by the burst receiver.
module bat_grant_list
  import bat_pkg::*;
#(
    localparam int IDX_W = $clog2(WIN_LIST_DEPTH),
    localparam int CNT_W = $clog2(WIN_LIST_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Append in placement order
    input  logic             i_append,
    // The cancelled mark of an entry is kept in flops, not in the RAM
    /* verilator lint_off UNUSEDSIGNAL */
    input  win_t             i_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [IDX_W-1:0] o_tail_idx,
    output logic [CNT_W-1:0] o_count,

    // GATE outcome from the downstream MAC
    input logic       i_done_valid,
    input gate_done_t i_done,

    // Head for the burst receiver
    output logic o_win_valid,
    output win_t o_win,
    input  logic i_win_pop
);

  // RAM word: the entry without its cancelled mark
  typedef struct packed {
    tq_t   start;
    tq_t   bd;
    tq_t   stop;
    llid_t llid;
    logic  disc;
    logic  rate_1g;
  } stored_t;

  localparam int ENTRY_W = $bits(stored_t);

  if ($bits(stored_t) != $bits(win_t) - 1) begin : g_entry_width
    $error("bat_grant_list: RAM word is not the list entry less its cancelled mark");
  end

  stored_t wr_word;
  stored_t rd_word;

  logic [IDX_W-1:0] tail_r;
  logic [IDX_W-1:0] head_r;
  logic [IDX_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;  // appended and not yet popped
  logic [CNT_W-1:0] unread_r;  // appended and not yet read out of the RAM
  logic rd_issue;
  logic rd_pending_r;
  logic out_valid_r;
  logic [ENTRY_W-1:0] ram_rd_data;
  logic pop;
  logic [WIN_LIST_DEPTH-1:0] cancel_r;
  logic [WIN_LIST_DEPTH-1:0] cancel_set;

  assign pop = i_win_pop && out_valid_r;

  // ENTRY RAM
  always_comb begin
    wr_word.start   = i_entry.start;
    wr_word.bd      = i_entry.bd;
    wr_word.stop    = i_entry.stop;
    wr_word.llid    = i_entry.llid;
    wr_word.disc    = i_entry.disc;
    wr_word.rate_1g = i_entry.rate_1g;
  end

  assign rd_issue = i_rst_n && unread_r != '0 && !rd_pending_r && !out_valid_r;

  bat_ram_2p #(
      .DEPTH(WIN_LIST_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_append && i_rst_n),
      .i_wr_addr(tail_r),
      .i_wr_data(wr_word),
      .i_rd_en  (rd_issue),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rd_data)
  );

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r       <= '0;
      head_r       <= '0;
      rd_ptr_r     <= '0;
      count_r      <= '0;
      unread_r     <= '0;
      rd_pending_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      rd_pending_r <= rd_issue;
      if (i_append) tail_r <= tail_r + 1'b1;
      if (rd_issue) rd_ptr_r <= rd_ptr_r + 1'b1;
      if (pop) head_r <= head_r + 1'b1;
      if (i_append && !pop) count_r <= count_r + 1'b1;
      else if (pop && !i_append) count_r <= count_r - 1'b1;
      if (i_append && !rd_issue) unread_r <= unread_r + 1'b1;
      else if (rd_issue && !i_append) unread_r <= unread_r - 1'b1;
      if (rd_pending_r) out_valid_r <= 1'b1;
      else if (pop) out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pending_r) rd_word <= ram_rd_data;
  end

  // CANCELLED MARKS
  // A GATE outcome marks only entries still in the list. An outcome that comes
  // after its windows were popped is ignored, so it cannot mark a reused slot.
  always_comb begin
    logic [IDX_W-1:0] idx;
    logic [IDX_W-1:0] offset;
    idx        = '0;
    offset     = '0;
    cancel_set = '0;
    if (i_done_valid && i_done.cancelled) begin
      for (int k = 0; k < GATE_GRANTS_MAX; k++) begin
        idx    = i_done.win_idx + IDX_W'(k);
        offset = idx - head_r;
        if (k < 32'(i_done.count) && {1'b0, offset} < count_r) cancel_set[idx] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_r <= '0;
    end else begin
      for (int i = 0; i < WIN_LIST_DEPTH; i++) begin
        if (i_append && tail_r == IDX_W'(i)) cancel_r[i] <= 1'b0;
        else if (cancel_set[i]) cancel_r[i] <= 1'b1;
      end
    end
  end

  // HEAD
  assign o_win_valid = out_valid_r;
  always_comb begin
    o_win.start     = rd_word.start;
    o_win.bd        = rd_word.bd;
    o_win.stop      = rd_word.stop;
    o_win.llid      = rd_word.llid;
    o_win.disc      = rd_word.disc;
    o_win.cancelled = cancel_r[head_r];
    o_win.rate_1g   = rd_word.rate_1g;
  end

  assign o_tail_idx = tail_r;
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append |-> count_r < CNT_W'(WIN_LIST_DEPTH))
  else $error("bat_grant_list: append to a full list");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_pop |-> out_valid_r)
  else $error("bat_grant_list: pop with no head");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= CNT_W'(WIN_LIST_DEPTH) && unread_r <= count_r)
  else $error("bat_grant_list: occupancy out of range");

  a_count_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) IDX_W'(count_r) == tail_r - head_r)
  else $error("bat_grant_list: occupancy disagrees with the pointers");
`endif  // FORMAL
`endif

endmodule
