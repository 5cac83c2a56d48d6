// Proof harness of the statistics read-modify-write pipeline, one bank at four links.
module bat_fv_stats
  import bat_pkg::*;
  import bat_stats_pkg::*;
#(
    parameter  int FIELDS = 2,
    parameter  bit OCTETS = 1'b1,
    parameter  bit TAIL   = 1'b0,
    localparam int LINKS  = 4,
    localparam int WIDTH  = FIELDS * CNT_W + (OCTETS ? OCTET_W : 0) + (TAIL ? CNT_W : 0)
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_op_valid,
    input op_t    i_op,
    input place_t i_read_place,
    input logic   i_clear_valid,
    input llid_t  i_clear_link
);

  localparam int ADDR_W = $clog2(LINKS);

  // SWEEP
  // Busy through reset and for one cycle per link after it, as bat_time
  // drives it at full size.
  logic sweep_busy_r;
  logic [ADDR_W-1:0] sweep_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_busy_r <= 1'b1;
      sweep_addr_r <= '0;
    end else if (sweep_busy_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (sweep_addr_r == ADDR_W'(LINKS - 1)) sweep_busy_r <= 1'b0;
    end
  end

  logic read_valid;
  logic [CNT_W-1:0] read_count;
  logic snap_valid;
  logic [WIDTH-1:0] snap_word;

  bat_stats_bank #(
      .FIELDS(FIELDS),
      .OCTETS(OCTETS),
      .TAIL  (TAIL),
      .LINKS (LINKS)
  ) u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_busy (sweep_busy_r),
      .i_sweep_addr (llid_t'(sweep_addr_r)),
      .i_op_valid   (i_op_valid),
      .i_op         (i_op),
      .i_read_place (i_read_place),
      .i_clear_valid(i_clear_valid),
      .i_clear_link (i_clear_link),
      .o_read_valid (read_valid),
      .o_read_count (read_count),
      .o_snap_valid (snap_valid),
      .o_snap_word  (snap_word)
  );

  // ENVIRONMENT
  // One operation of any kind, on any link, in any cycle after the sweep,
  // and a clear of any link in any cycle. Events count in fields the bank
  // holds, and a read may name any counter.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (sweep_busy_r) assume (!i_op_valid);
    assume (32'(i_op.link) < LINKS);
    assume (32'(i_clear_link) < LINKS);
    assume (i_op.kind == OP_EVENT || i_op.kind == OP_READ || i_op.kind == OP_SNAP);
    if (i_op.kind == OP_EVENT) begin
      assume (32'(i_op.field) < FIELDS + 32'(TAIL));
      assume (!i_op.extra || 32'(i_op.extra_field) < FIELDS);
      if (!OCTETS) assume (i_op.bytes == '0);
    end
  end

  // COVER
  // An operation meets each of the three ahead of it on the same link, and a
  // clear meets an event on its link in the add cycle.
  logic [2:0][ADDR_W-1:0] link_r;
  logic [2:0] event_r;

  always_ff @(posedge i_clk) begin
    link_r  <= {link_r[1:0], ADDR_W'(i_op.link)};
    event_r <= {event_r[1:0], i_op_valid && i_op.kind == OP_EVENT};
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_forward_1 :
      cover (u_bank.s2_valid_r && u_bank.s2_ahead_r && u_bank.s2_op_r.kind == OP_SNAP);
      c_forward_2 : cover (u_bank.s1_valid_r && u_bank.fwd_s3 && u_bank.s1_op_r.kind == OP_READ);
      c_forward_3 :
      cover (u_bank.s1_valid_r && !u_bank.fwd_s3 && u_bank.fwd_wb
          && u_bank.s1_op_r.kind == OP_EVENT);
      c_forward_all : cover (i_op_valid && event_r == '1 && link_r == {3{ADDR_W'(i_op.link)}});
      c_clear_meets_add :
      cover (i_clear_valid && u_bank.s2_valid_r
          && u_bank.s2_op_r.kind == OP_EVENT && u_bank.s2_op_r.link == i_clear_link);
      c_read_cleared :
      cover (u_bank.s1_valid_r && u_bank.s1_op_r.kind == OP_READ && u_bank.stale1
          && u_bank.fwd_s3 && u_bank.s3_kind_r == OP_EVENT);
    end
  end

endmodule

bind bat_stats_bank bat_fv_stats_chk #(
    .FIELDS(FIELDS),
    .OCTETS(OCTETS),
    .TAIL  (TAIL),
    .LINKS (LINKS)
) u_fv_chk (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_sweep_busy (i_sweep_busy),
    .i_sweep_addr (i_sweep_addr),
    .i_op_valid   (i_op_valid),
    .i_op         (i_op),
    .i_read_place (i_read_place),
    .i_clear_valid(i_clear_valid),
    .i_clear_link (i_clear_link),
    .o_read_valid (o_read_valid),
    .o_read_count (o_read_count),
    .o_snap_valid (o_snap_valid),
    .o_snap_word  (o_snap_word),
    .s1_valid_r   (s1_valid_r),
    .s1_op_r      (s1_op_r),
    .s1_place_r   (s1_place_r),
    .s2_valid_r   (s2_valid_r),
    .s2_op_r      (s2_op_r),
    .s2_base_r    (s2_base_r),
    .s2_ahead_r   (s2_ahead_r),
    .s2_stale_r   (s2_stale_r),
    .base         (base),
    .s3_valid_r   (s3_valid_r),
    .s3_kind_r    (s3_kind_r),
    .s3_link_r    (s3_link_r),
    .s3_word_r    (s3_word_r),
    .wb_valid_r   (wb_valid_r),
    .wb_link_r    (wb_link_r),
    .wb_word_r    (wb_word_r),
    .stale_r      (stale_r),
    .ram          (u_ram.g_flop.mem),
    .rd_word      (rd_word)
);
