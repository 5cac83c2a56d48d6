// One per-link counter RAM with its read-modify-write pipeline.
module bat_stats_bank
  import bat_pkg::*;
  import bat_stats_pkg::*;
#(
    parameter  int FIELDS = 1,
    parameter  bit OCTETS = 1'b0,
    // One more count after the octets, field index FIELDS
    parameter  bit TAIL   = 1'b0,
    // Links in the RAM, a power of two. Fewer than LLID_N only in proofs.
    parameter  int LINKS  = LLID_N,
    localparam int WIDTH  = FIELDS * CNT_W + (OCTETS ? OCTET_W : 0) + (TAIL ? CNT_W : 0)
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    // One operation a cycle
    input logic i_op_valid,
    input op_t  i_op,

    // Counter of a host read, held with its operations
    input place_t i_read_place,

    // CLEAR_ALL reaching a link
    input logic  i_clear_valid,
    input llid_t i_clear_link,

    // Count seen by a host read, one cycle after its operation
    output logic             o_read_valid,
    output logic [CNT_W-1:0] o_read_count,

    // Word taken by a snapshot, two cycles after its operation
    output logic             o_snap_valid,
    output logic [WIDTH-1:0] o_snap_word
);

  typedef logic [WIDTH-1:0] word_t;

  localparam int ADDR_W = $clog2(LINKS);

  // An operation reads in stage 0, takes the forwarded or RAM word in stage 1,
  // adds in stage 2 and writes in stage 3. Writes of the three operations
  // ahead of it are forwarded: the one writing now and the one written last
  // cycle in stage 1, the one adding now in stage 2. A host read answers from
  // stage 1 and leaves out the operation adding then.
  logic s1_valid_r;
  op_t s1_op_r;
  // Only the field and octet bits matter here
  /* verilator lint_off UNUSEDSIGNAL */
  place_t s1_place_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s2_valid_r;
  // A bank without octets has no use for the byte count
  /* verilator lint_off UNUSEDSIGNAL */
  op_t s2_op_r;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t s2_base_r;
  logic s2_ahead_r;  // the operation ahead writes this link
  logic s2_stale_r;
  logic s3_valid_r;
  op_kind_e s3_kind_r;
  llid_t s3_link_r;
  word_t s3_word_r;
  logic wb_valid_r;
  llid_t wb_link_r;
  word_t wb_word_r;

  logic [LINKS-1:0] stale_r;  // cleared by CLEAR_ALL, read as zero until written

  logic rd_en;
  word_t rd_word;
  logic wr_en;
  llid_t wr_addr;
  word_t wr_word;

  function automatic logic writes(input op_kind_e kind);
    return kind != OP_READ;
  endfunction

  // STAGE 0
  // A read of the address being written would race the write, and the
  // forwarding path covers it, so the read is left out.
  assign rd_en = i_rst_n && i_op_valid && !(wr_en && wr_addr == i_op.link);

  bat_ram_2p #(
      .DEPTH(LINKS),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr[ADDR_W-1:0]),
      .i_wr_data(wr_word),
      .i_rd_en  (rd_en),
      .i_rd_addr(i_op.link[ADDR_W-1:0]),
      .o_rd_data(rd_word)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_op_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      s1_op_r    <= i_op;
      s1_place_r <= i_read_place;
    end
  end

  // STAGE 1
  logic  fwd_s3;
  logic  fwd_wb;
  logic  ahead;
  word_t base1;

  assign fwd_s3 = s3_valid_r && writes(s3_kind_r) && s3_link_r == s1_op_r.link;
  assign fwd_wb = wb_valid_r && wb_link_r == s1_op_r.link;
  assign ahead  = s2_valid_r && writes(s2_op_r.kind) && s2_op_r.link == s1_op_r.link;

  always_comb begin
    if (fwd_s3) base1 = s3_word_r;
    else if (fwd_wb) base1 = wb_word_r;
    else base1 = rd_word;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  // The cleared flag as stage 2 will see it: a clear now sets it after the
  // write of the operation ahead has taken it.
  logic stale1;
  logic stale2;

  assign stale1 = stale_r[s1_op_r.link];
  assign stale2 = (i_clear_valid && i_clear_link == s1_op_r.link) || (stale1 && !ahead);

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_op_r    <= s1_op_r;
      s2_base_r  <= base1;
      s2_ahead_r <= ahead;
      s2_stale_r <= stale2;
    end
  end

  // HOST READ
  localparam int FIELDS_W = FIELDS * CNT_W;
  localparam int TAIL_LSB = FIELDS_W + (OCTETS ? OCTET_W : 0);

  word_t read_word;
  logic [CNT_W-1:0] read_count;

  assign read_word = stale1 ? '0 : base1;

  logic [CNT_W-1:0] read_octets;

  if (OCTETS) begin : g_read_octets
    assign read_octets = s1_place_r.high ? CNT_W'(read_word[TAIL_LSB-1:FIELDS_W+CNT_W])
        : read_word[FIELDS_W+:CNT_W];
  end else begin : g_read_no_octets
    assign read_octets = '0;
  end

  always_comb begin
    read_count = '0;
    for (int f = 0; f < FIELDS; f++) begin
      if (s1_place_r.field == FIELD_W'(f)) read_count = read_word[f*CNT_W+:CNT_W];
    end
    if (s1_place_r.octets) read_count = read_octets;
    if (TAIL && s1_place_r.tail) read_count = read_word[WIDTH-1-:CNT_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_read_valid <= 1'b0;
    else o_read_valid <= s1_valid_r && s1_op_r.kind == OP_READ;
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_op_r.kind == OP_READ) o_read_count <= read_count;
  end

  // STAGE 2
  word_t base;
  word_t sum;
  logic [FIELDS_W-1:0] sum_fields;

  always_comb begin
    if (s2_stale_r) base = '0;
    else if (s2_ahead_r) base = s3_word_r;
    else base = s2_base_r;
  end

  always_comb begin
    logic [CNT_W-1:0] add;
    for (int f = 0; f < FIELDS; f++) begin
      add = '0;
      if (s2_op_r.field == FIELD_W'(f)) add = add + CNT_W'(s2_op_r.inc);
      if (s2_op_r.extra && s2_op_r.extra_field == FIELD_W'(f)) add = add + 1'b1;
      sum_fields[f*CNT_W+:CNT_W] = base[f*CNT_W+:CNT_W] + add;
    end
  end

  if (OCTETS && TAIL) begin : g_octets_tail
    logic [CNT_W-1:0] tail_add;

    assign tail_add = s2_op_r.field == FIELD_W'(FIELDS) ? CNT_W'(s2_op_r.inc) : '0;
    assign sum = {
      base[WIDTH-1-:CNT_W] + tail_add,
      base[TAIL_LSB-1:FIELDS_W] + OCTET_W'(s2_op_r.bytes),
      sum_fields
    };
  end else if (OCTETS) begin : g_octets
    assign sum = {base[WIDTH-1:FIELDS_W] + OCTET_W'(s2_op_r.bytes), sum_fields};
  end else if (TAIL) begin : g_tail
    logic [CNT_W-1:0] tail_add;

    assign tail_add = s2_op_r.field == FIELD_W'(FIELDS) ? CNT_W'(s2_op_r.inc) : '0;
    assign sum = {base[WIDTH-1-:CNT_W] + tail_add, sum_fields};
  end else begin : g_fields
    assign sum = sum_fields;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r   <= 1'b0;
      o_snap_valid <= 1'b0;
    end else begin
      s3_valid_r   <= s2_valid_r;
      o_snap_valid <= s2_valid_r && s2_op_r.kind == OP_SNAP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_kind_r <= s2_op_r.kind;
      s3_link_r <= s2_op_r.link;
      s3_word_r <= s2_op_r.kind == OP_SNAP ? '0 : sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r && s2_op_r.kind == OP_SNAP) o_snap_word <= base;
  end

  // A write consumes the stale mark. A clear in the same cycle comes after
  // the operation, so it wins.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      if (s2_valid_r && writes(s2_op_r.kind)) stale_r[s2_op_r.link] <= 1'b0;
      if (i_clear_valid) stale_r[i_clear_link] <= 1'b1;
    end
  end

  // STAGE 3
  always_comb begin
    if (!i_rst_n) begin
      wr_en   = 1'b0;
      wr_addr = i_sweep_addr;
      wr_word = '0;
    end else if (i_sweep_busy) begin
      wr_en   = 1'b1;
      wr_addr = i_sweep_addr;
      wr_word = '0;
    end else begin
      wr_en   = s3_valid_r && writes(s3_kind_r);
      wr_addr = s3_link_r;
      wr_word = s3_word_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wb_valid_r <= 1'b0;
    else wb_valid_r <= wr_en && !i_sweep_busy;
  end

  always_ff @(posedge i_clk) begin
    if (wr_en) begin
      wb_link_r <= wr_addr;
      wb_word_r <= wr_word;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_op_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_busy |-> !i_op_valid)
  else $error("bat_stats_bank: operation during the sweep");

  a_field_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_valid && i_op.kind == OP_EVENT |-> 32'(i_op.field) < FIELDS + 32'(TAIL)
      && (!i_op.extra || 32'(i_op.extra_field) < FIELDS))
  else $error("bat_stats_bank: event for a field the bank does not hold");

  if (!OCTETS) begin : g_no_octet_check
    a_octets_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_op_valid && i_op.kind == OP_EVENT |-> i_op.bytes == '0)
    else $error("bat_stats_bank: octets for a bank without an octet counter");
  end

  a_stale_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> s2_stale_r == stale_r[s2_op_r.link])
  else $error("bat_stats_bank: cleared flag of stage 2 differs from the flag table");

  // Forwarding reference: the newest write to the link of the operation in
  // stage 2 must be what it adds to, unless CLEAR_ALL reached the link.
  word_t model_r[LINKS];
  logic [LINKS-1:0] model_known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_known_r <= '0;
    end else if (i_sweep_busy) begin
      model_known_r[i_sweep_addr] <= 1'b1;
      model_r[i_sweep_addr] <= '0;
    end else if (s2_valid_r && writes(s2_op_r.kind)) begin
      model_known_r[s2_op_r.link] <= 1'b1;
      model_r[s2_op_r.link] <= s2_op_r.kind == OP_SNAP ? '0 : sum;
    end
  end

  a_forwarding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && model_known_r[s2_op_r.link] && !stale_r[s2_op_r.link]
      |-> base == model_r[s2_op_r.link])
  else $error("bat_stats_bank: read-modify-write did not see the latest write of its link");
`endif

endmodule
