// Tags of the blocks in the decoder core and the correction store of their records.
module bat_us1g_fec_store
  import bat_pkg::*;
  import bat_us1g_fec_pkg::*;
#(
    parameter int ENTRIES = 16,
    parameter int TAGS = 16,
    localparam int LEVEL_W = $clog2(ENTRIES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Runs handed to the core
    input logic                  i_run_start,
    input logic [US1G_TAG_W-1:0] i_run_tag,
    input logic                  i_run_abort,

    // Records of the core
    input  logic                        i_valid,
    input  us1g_corr_t                  i_corr,
    input  logic       [US1G_TAG_W-1:0] i_tag,
    output logic                        o_ready,

    // FEC frames arriving
    input logic                       i_open,           // the first byte of one
    input logic                       i_rollback,
    input logic [US1G_FRAME_NO_W-1:0] i_rollback_frame,

    // Read side
    output us1g_corr_t [        1:0] o_head,   // [0] the oldest record
    output logic       [LEVEL_W-1:0] o_level,
    input  logic       [        1:0] i_free    // records freed this cycle
);

  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int TAG_INDEX_W = $clog2(TAGS);
  localparam int TAG_LEVEL_W = $clog2(TAGS + 1);

  localparam int FRAME_LSB = US1G_TAG_W - US1G_FRAME_NO_W;

  // TAG LIST
  // Records leave the core in the order of the runs, so the oldest tag
  // belongs to the next record. A tag marked discard is a rolled-back
  // frame's, and its record is counted but not kept.
  typedef struct packed {
    logic                  discard;
    logic [US1G_TAG_W-1:0] tag;
  } tag_entry_t;

  tag_entry_t [TAGS-1:0] tags_r;
  logic [TAG_INDEX_W-1:0] tag_head_r;
  logic [TAG_INDEX_W-1:0] tag_tail_r;  // next free entry
  logic [TAG_LEVEL_W-1:0] tag_level_r;
  logic record_discard;
  logic tag_pop;
  logic tag_push;
  logic [TAG_INDEX_W-1:0] tag_tail_nxt;

  assign record_discard = tags_r[tag_head_r].discard || (i_rollback && tags_r[tag_head_r].tag[US1G_TAG_W-1:FRAME_LSB] == i_rollback_frame);
  assign tag_pop = i_valid;
  assign tag_push = i_run_start;
  assign tag_tail_nxt = tag_tail_r - TAG_INDEX_W'(i_run_abort) + TAG_INDEX_W'(tag_push);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_head_r  <= '0;
      tag_tail_r  <= '0;
      tag_level_r <= '0;
    end else begin
      tag_head_r <= tag_head_r + TAG_INDEX_W'(tag_pop);
      tag_tail_r <= tag_tail_nxt;
      tag_level_r <= tag_level_r + TAG_LEVEL_W'(tag_push) - TAG_LEVEL_W'(tag_pop) - TAG_LEVEL_W'(i_run_abort);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < TAGS; e++) begin
      if (i_rollback && tags_r[e].tag[US1G_TAG_W-1:FRAME_LSB] == i_rollback_frame)
        tags_r[e].discard <= 1'b1;
    end
    if (tag_push) begin
      tags_r[tag_tail_r].tag <= i_run_tag;
      tags_r[tag_tail_r].discard <= i_rollback && i_run_tag[US1G_TAG_W-1:FRAME_LSB] == i_rollback_frame;
    end
  end

  // STORE
  // Records are written and freed in block order. A rolled-back frame's
  // records are the newest ones, so they are taken off the write end.
  typedef struct packed {
    logic [US1G_TAG_W-1:0] tag;
    us1g_corr_t            corr;
  } record_t;

  record_t [ENTRIES-1:0] store_r;
  logic [INDEX_W-1:0] read_r;
  logic [INDEX_W-1:0] write_r;
  logic [LEVEL_W-1:0] level_r;
  logic write;
  logic [LEVEL_W-1:0] removed;

  assign o_ready = level_r != LEVEL_W'(ENTRIES) || record_discard;
  assign write   = i_valid && !record_discard;

  // Records of the newest frame in the store. Only a frame still arriving
  // can be rolled back, and its records are then exactly these. The count
  // restarts with each FEC frame, because frame numbers repeat every 128
  // frames and a short frame brings no record to restart it.
  logic [US1G_FRAME_NO_W-1:0] recent_frame_r;
  logic [LEVEL_W-1:0] recent_r;

  assign removed = i_rollback && recent_frame_r == i_rollback_frame ? recent_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_frame_r <= '0;
      recent_r <= '0;
    end else if (write) begin
      recent_frame_r <= i_tag[US1G_TAG_W-1:FRAME_LSB];
      recent_r <= i_tag[US1G_TAG_W-1:FRAME_LSB] == recent_frame_r ? recent_r + 1'b1 : LEVEL_W'(1);
    end else if (removed != '0 || i_open) begin
      recent_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= '0;
      write_r <= '0;
      level_r <= '0;
    end else begin
      read_r  <= read_r + INDEX_W'(i_free);
      write_r <= write_r + INDEX_W'(write) - INDEX_W'(removed);
      level_r <= level_r + LEVEL_W'(write) - LEVEL_W'(i_free) - removed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write) store_r[write_r] <= '{tag: i_tag, corr: i_corr};
  end

  assign o_head[0] = store_r[read_r].corr;
  assign o_head[1] = store_r[read_r+1'b1].corr;
  assign o_level   = level_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_store_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> level_r != LEVEL_W'(ENTRIES))
  else $error("bat_us1g_fec_store: record written to a full store");

  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_free) <= 32'(level_r))
  else $error("bat_us1g_fec_store: %0d records freed of %0d", i_free, level_r);

  a_record_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> tag_level_r != '0 && tags_r[tag_head_r].tag == i_tag)
  else $error("bat_us1g_fec_store: record of tag %h, oldest run %h", i_tag, tags_r[tag_head_r].tag);

  a_tag_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_push |-> tag_level_r - TAG_LEVEL_W'(tag_pop) != TAG_LEVEL_W'(TAGS))
  else $error("bat_us1g_fec_store: more than %0d runs in the core", TAGS);

  a_abort_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_abort |-> tag_level_r != '0 && !tag_push)
  else $error("bat_us1g_fec_store: abort without a run");

  // The rolled-back frame's records are the newest
  a_removed_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_rollback && removed != '0 |-> store_r[write_r-1'b1].tag[US1G_TAG_W-1:FRAME_LSB] == i_rollback_frame)
  else $error("bat_us1g_fec_store: rolled-back records not at the write end");

  a_free_not_removed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n |-> 32'(i_free) + 32'(removed) <= 32'(level_r))
  else $error("bat_us1g_fec_store: a freed record is also removed");
`endif

endmodule
