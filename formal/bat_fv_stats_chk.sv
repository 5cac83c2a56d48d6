// Shadow counters of one statistics bank, compared with every read and snapshot.
module bat_fv_stats_chk
  import bat_pkg::*;
  import bat_stats_pkg::*;
#(
    parameter  int FIELDS = 1,
    parameter  bit OCTETS = 1'b0,
    parameter  bit TAIL   = 1'b0,
    parameter  int LINKS  = LLID_N,
    localparam int WIDTH  = FIELDS * CNT_W + (OCTETS ? OCTET_W : 0) + (TAIL ? CNT_W : 0)
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    // Bank ports
    input logic               i_op_valid,
    input op_t                i_op,
    input place_t             i_read_place,
    input logic               i_clear_valid,
    input llid_t              i_clear_link,
    input logic               o_read_valid,
    input logic   [CNT_W-1:0] o_read_count,
    input logic               o_snap_valid,
    input logic   [WIDTH-1:0] o_snap_word,

    // Pipeline, forwarding registers and RAM
    input logic                 s1_valid_r,
    input op_t                  s1_op_r,
    input place_t               s1_place_r,
    input logic                 s2_valid_r,
    input op_t                  s2_op_r,
    input logic     [WIDTH-1:0] s2_base_r,
    input logic                 s2_ahead_r,
    input logic                 s2_stale_r,
    input logic     [WIDTH-1:0] base,
    input logic                 s3_valid_r,
    input op_kind_e             s3_kind_r,
    input llid_t                s3_link_r,
    input logic     [WIDTH-1:0] s3_word_r,
    input logic                 wb_valid_r,
    input llid_t                wb_link_r,
    input logic     [WIDTH-1:0] wb_word_r,
    input logic     [LINKS-1:0] stale_r,
    input logic     [WIDTH-1:0] ram       [LINKS],
    input logic     [WIDTH-1:0] rd_word
);

  localparam int FIELDS_W = FIELDS * CNT_W;
  localparam int TAIL_LSB = FIELDS_W + (OCTETS ? OCTET_W : 0);

  typedef logic [WIDTH-1:0] word_t;

  // OWN PIPELINE
  // The operations are staged again here, so that the shadow takes each
  // one in its add cycle without looking at the bank's own registers.
  logic c1_valid_r;
  op_t c1_op_r;
  place_t c1_place_r;
  logic c2_valid_r;
  op_t c2_op_r;
  logic c3_valid_r;
  op_t c3_op_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
      c3_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= i_op_valid;
      c2_valid_r <= c1_valid_r;
      c3_valid_r <= c2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_op_r    <= i_op;
    c1_place_r <= i_read_place;
    c2_op_r    <= c1_op_r;
    c3_op_r    <= c2_op_r;
  end

  // SHADOW COUNTERS
  // One word a link in the bank's layout. An event counts in its add cycle,
  // a snapshot zeroes the word after taking it, and a clear in the same cycle
  // comes after both. The sweep zeroes every link after reset.
  word_t shadow_r[LINKS];
  logic [LINKS-1:0] known_r;
  word_t event_word;
  logic [FIELDS_W-1:0] added_fields;
  word_t added;

  assign event_word = shadow_r[c2_op_r.link];

  always_comb begin
    for (int f = 0; f < FIELDS; f++) begin
      added_fields[f*CNT_W+:CNT_W] = event_word[f*CNT_W+:CNT_W];
      if (c2_op_r.field == FIELD_W'(f)) begin
        added_fields[f*CNT_W+:CNT_W] = added_fields[f*CNT_W+:CNT_W] + CNT_W'(c2_op_r.inc);
      end
      if (c2_op_r.extra && c2_op_r.extra_field == FIELD_W'(f)) begin
        added_fields[f*CNT_W+:CNT_W] = added_fields[f*CNT_W+:CNT_W] + 1'b1;
      end
    end
  end

  // The tail count follows the octets and takes field index FIELDS
  logic [CNT_W-1:0] tail_inc;

  assign tail_inc = c2_op_r.field == FIELD_W'(FIELDS) ? CNT_W'(c2_op_r.inc) : '0;

  if (OCTETS && TAIL) begin : g_octets_tail
    assign added = {
      event_word[WIDTH-1-:CNT_W] + tail_inc,
      event_word[TAIL_LSB-1:FIELDS_W] + OCTET_W'(c2_op_r.bytes),
      added_fields
    };
  end else if (OCTETS) begin : g_octets
    assign added = {event_word[WIDTH-1:FIELDS_W] + OCTET_W'(c2_op_r.bytes), added_fields};
  end else if (TAIL) begin : g_tail
    assign added = {event_word[WIDTH-1-:CNT_W] + tail_inc, added_fields};
  end else begin : g_no_octets
    assign added = added_fields;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else if (i_sweep_busy) begin
      known_r[i_sweep_addr]  <= 1'b1;
      shadow_r[i_sweep_addr] <= '0;
      if (i_clear_valid) shadow_r[i_clear_link] <= '0;
    end else begin
      if (c2_valid_r && c2_op_r.kind == OP_EVENT) shadow_r[c2_op_r.link] <= added;
      if (c2_valid_r && c2_op_r.kind == OP_SNAP) shadow_r[c2_op_r.link] <= '0;
      if (i_clear_valid) shadow_r[i_clear_link] <= '0;
    end
  end

  // EXPECTED ANSWERS
  // A read answers the word its stage 1 sees, which leaves out the operation
  // adding in that cycle. A snapshot takes the word its stage 2 adds to.
  word_t read_word;
  logic [CNT_W-1:0] read_expect;
  logic [CNT_W-1:0] read_expect_r;
  word_t snap_expect_r;
  logic read_known_r;
  logic snap_known_r;

  logic [CNT_W-1:0] read_octets;

  assign read_word = shadow_r[c1_op_r.link];

  if (OCTETS) begin : g_read_octets
    assign read_octets = c1_place_r.high ? CNT_W'(read_word[TAIL_LSB-1:FIELDS_W+CNT_W])
        : read_word[FIELDS_W+:CNT_W];
  end else begin : g_read_no_octets
    assign read_octets = '0;
  end

  always_comb begin
    read_expect = '0;
    for (int f = 0; f < FIELDS; f++) begin
      if (c1_place_r.field == FIELD_W'(f)) read_expect = read_word[f*CNT_W+:CNT_W];
    end
    if (c1_place_r.octets) read_expect = read_octets;
    if (TAIL && c1_place_r.tail) read_expect = read_word[WIDTH-1-:CNT_W];
  end

  always_ff @(posedge i_clk) begin
    read_expect_r <= read_expect;
    read_known_r  <= known_r[c1_op_r.link];
    snap_expect_r <= shadow_r[c2_op_r.link];
    snap_known_r  <= known_r[c2_op_r.link];
  end

  // Operations the bank can take: a known kind, and events on its own fields
  function automatic logic well_formed(input op_t op);
    if (op.kind == OP_READ || op.kind == OP_SNAP) return 1'b1;
    return op.kind == OP_EVENT && 32'(op.field) < FIELDS + 32'(TAIL)
        && (!op.extra || 32'(op.extra_field) < FIELDS) && (OCTETS || op.bytes == '0);
  endfunction

  // LINK VALUES
  // The value of a link is the word in stage 3 when that stage writes it,
  // else the RAM word, and zero while the link is marked cleared.
  function automatic word_t link_value(input int l);
    if (s3_valid_r && s3_kind_r != OP_READ && 32'(s3_link_r) == l) return s3_word_r;
    return ram[l];
  endfunction

  // PROPERTIES
  logic read_in_time;
  logic read_count_ok;
  logic snap_in_time;
  logic snap_word_ok;
  logic stage2_base;
  logic values;
  logic pipeline;
  logic forward_regs;
  logic link_range;

  always_comb begin
    // Every read and snapshot is answered in its cycle with the shadow count
    read_in_time = o_read_valid == (c2_valid_r && c2_op_r.kind == OP_READ);
    read_count_ok = !o_read_valid || !read_known_r || o_read_count == read_expect_r;
    snap_in_time = o_snap_valid == (c3_valid_r && c3_op_r.kind == OP_SNAP);
    snap_word_ok = !o_snap_valid || !snap_known_r || o_snap_word == snap_expect_r;

    // The word that stage 2 adds to is the shadow word of its link
    stage2_base = !s2_valid_r || !known_r[s2_op_r.link] || base == shadow_r[s2_op_r.link];

    // Lemmas: every known link's RAM or stage 3 word is its shadow word, and
    // the bank's stages and forwarding registers agree with it
    values = 1'b1;
    for (int l = 0; l < LINKS; l++) begin
      if (known_r[l]) begin
        values = values && (stale_r[l] ? shadow_r[l] == '0 : link_value(l) == shadow_r[l]);
      end
    end
    // The sweep follows reset, so nothing is in the stages while it runs
    if (i_sweep_busy) begin
      values = values && !c1_valid_r && !c2_valid_r && !c3_valid_r && !wb_valid_r;
      for (int l = 0; l < LINKS; l++) values = values && known_r[l] == (32'(l) < 32'(i_sweep_addr));
    end else begin
      values = values && known_r == '1;
    end

    pipeline = s1_valid_r == c1_valid_r && s2_valid_r == c2_valid_r && s3_valid_r == c3_valid_r;
    if (s1_valid_r) begin
      pipeline = pipeline && s1_op_r == c1_op_r && s1_place_r == c1_place_r && well_formed(c1_op_r);
    end
    if (s2_valid_r) pipeline = pipeline && s2_op_r == c2_op_r && well_formed(c2_op_r);
    if (s3_valid_r) pipeline = pipeline && s3_kind_r == c3_op_r.kind && s3_link_r == c3_op_r.link;

    forward_regs = 1'b1;
    if (wb_valid_r) forward_regs = ram[wb_link_r] == wb_word_r;
    if (s1_valid_r && !(wb_valid_r && wb_link_r == s1_op_r.link)) begin
      forward_regs = forward_regs && rd_word == ram[s1_op_r.link];
    end
    if (s2_valid_r) begin
      forward_regs = forward_regs && s2_stale_r == stale_r[s2_op_r.link];
      if (s2_ahead_r) begin
        forward_regs = forward_regs && s3_valid_r && s3_kind_r != OP_READ
            && s3_link_r == s2_op_r.link;
      end else if (!s2_stale_r && known_r[s2_op_r.link]) begin
        forward_regs = forward_regs && s2_base_r == ram[s2_op_r.link]
            && !(s3_valid_r && s3_kind_r != OP_READ && s3_link_r == s2_op_r.link);
      end
    end

    link_range = (!s1_valid_r || 32'(s1_op_r.link) < LINKS)
        && (!s2_valid_r || 32'(s2_op_r.link) < LINKS)
        && (!s3_valid_r || 32'(s3_link_r) < LINKS)
        && (!wb_valid_r || 32'(wb_link_r) < LINKS);
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_read_in_time : assert (read_in_time);
      a_read_count : assert (read_count_ok);
      a_snap_in_time : assert (snap_in_time);
      a_snap_word : assert (snap_word_ok);
      a_stage2_base : assert (stage2_base);
      a_values : assert (values);
      a_pipeline : assert (pipeline);
      a_forward_regs : assert (forward_regs);
      a_link_range : assert (link_range);
    end
  end
`else
  a_read_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_in_time)
  else $error("stats check: read answer missing or out of turn");

  a_read_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_count_ok)
  else $error("stats check: read %0d, shadow %0d", $sampled(o_read_count), $sampled(read_expect_r));

  a_snap_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_in_time)
  else $error("stats check: snapshot word missing or out of turn");

  a_snap_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_word_ok)
  else
    $error("stats check: snapshot %h, shadow %h", $sampled(o_snap_word), $sampled(snap_expect_r));

  a_stage2_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage2_base)
  else $error("stats check: link %0d adds to a word other than its shadow", $sampled(s2_op_r.link));

  a_values :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) values)
  else $error("stats check: a link's RAM word differs from its shadow word");

  a_pipeline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipeline)
  else $error("stats check: bank stages differ from the operations offered");

  a_forward_regs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forward_regs)
  else $error("stats check: forwarding registers differ from the RAM");

  a_link_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_range)
  else $error("stats check: link past the RAM depth");
`endif

endmodule
