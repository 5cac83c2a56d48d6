// Order check of the 1G frame buffer: every committed frame leaves once, in order, with its own context.
module bat_fv_us1g_fec_chk
  import bat_pkg::*;
  import bat_us1g_pkg::*;
#(
    parameter int INDEX_W = 4,  // frame ordinals, modulo
    parameter int OFFSET_W = 11,  // byte offsets in a frame
    parameter int IDLE_MAX = 4  // cycles the read may idle with a frame waiting, plain frames only
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input us1g_byte_t     [1:0] i_byte,
    input us1g_ctx_t            i_ctx,
    input us1g_fec_byte_t [1:0] o_byte,
    input us1g_ctx_t            o_ctx,
    input us1g_fec_evt_t        o_evt,

    // The watched frame, by ordinal among committed frames, and a byte of it
    input logic [ INDEX_W-1:0] i_watch,
    input logic [OFFSET_W-1:0] i_watch_byte,
    input logic                i_plain_only   // every frame is plain, so none waits for the decoder
);

  // INPUT SIDE
  // A frame whose last byte is good is committed unless the buffer drop
  // comes in the next cycle. Parity bytes are not frame bytes.
  logic [INDEX_W-1:0] committed_r;  // frames committed so far
  logic [OFFSET_W-1:0] in_offset_r;  // stored bytes of the arriving frame
  logic [OFFSET_W-1:0] in_offset_nxt;
  logic data_done_r;
  logic candidate_r;  // a good last byte in the last cycle
  us1g_ctx_t in_ctx_r;
  us1g_ctx_t in_ctx_now;
  logic [7:0] in_byte_r;  // watched byte of the arriving frame
  logic in_seen_r;
  logic [OFFSET_W-1:0] in_length_r;
  logic opening;
  logic [1:0] ends;
  logic good_end;
  logic [1:0] data;
  logic [1:0] watched_in;

  // Record of the watched frame once committed
  logic kept_r;
  us1g_ctx_t kept_ctx_r;
  logic [7:0] kept_byte_r;
  logic kept_seen_r;
  logic [OFFSET_W-1:0] kept_length_r;

  always_comb begin
    opening = i_byte[0].valid && i_byte[0].first;
    in_ctx_now = opening ? i_ctx : in_ctx_r;
    for (int s = 0; s < 2; s++) ends[s] = i_byte[s].valid && i_byte[s].last;
    good_end = ends[0] ? !i_byte[0].bad : ends[1] && !i_byte[1].bad;
    data[0] = i_byte[0].valid && !i_byte[0].parity && (opening || !data_done_r);
    data[1] = i_byte[1].valid && !i_byte[1].parity && !i_byte[0].data_last && (opening || !data_done_r);
    watched_in[0] = data[0] && (opening ? '0 : in_offset_r) == i_watch_byte;
    watched_in[1] = data[1] && (opening ? '0 : in_offset_r) + OFFSET_W'(data[0]) == i_watch_byte;
    in_offset_nxt = (opening ? '0 : in_offset_r) + OFFSET_W'(data[0]) + OFFSET_W'(data[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r <= '0;
      in_offset_r <= '0;
      data_done_r <= 1'b0;
      candidate_r <= 1'b0;
      in_seen_r <= 1'b0;
      kept_r <= 1'b0;
    end else begin
      in_offset_r <= in_offset_nxt;
      if (opening) data_done_r <= 1'b0;
      if ((data[0] && i_byte[0].data_last) || (data[1] && i_byte[1].data_last)) data_done_r <= 1'b1;
      if (opening) in_ctx_r <= i_ctx;
      if (opening) in_seen_r <= 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (watched_in[s]) begin
          in_byte_r <= i_byte[s].data;
          in_seen_r <= 1'b1;
        end
      end
      candidate_r <= good_end && i_byte[0].valid;
      if (good_end && i_byte[0].valid) in_length_r <= in_offset_nxt;
      if (candidate_r && !o_evt[EV_US1G_BUF_DROP]) begin
        committed_r <= committed_r + 1'b1;
        if (committed_r == i_watch) begin
          kept_r <= 1'b1;
          kept_ctx_r <= in_ctx_r;
          kept_byte_r <= in_byte_r;
          kept_seen_r <= in_seen_r;
          kept_length_r <= in_length_r;
        end
      end
    end
  end

  // OUTPUT SIDE
  logic [INDEX_W-1:0] started_r;  // frames whose first byte has left
  logic [INDEX_W-1:0] out_frame;  // ordinal of the frame leaving now
  logic [OFFSET_W-1:0] out_offset_r;
  logic out_open_r;
  logic [INDEX_W-1:0] finished_r;
  logic [$clog2(IDLE_MAX+1)-1:0] idle_r;

  assign out_frame = o_byte[0].valid && o_byte[0].first ? started_r : started_r - 1'b1;

  // Checks of this cycle
  logic leave_committed;  // a frame starts only once it is committed
  logic leave_in_frame;  // bytes leave inside a frame, first to last
  logic leave_context;
  logic leave_byte;
  logic leave_length;
  logic read_busy;

  always_comb begin
    logic [OFFSET_W-1:0] offset;
    leave_committed = 1'b1;
    leave_in_frame = 1'b1;
    leave_context = 1'b1;
    leave_byte = 1'b1;
    leave_length = 1'b1;
    offset = o_byte[0].valid && o_byte[0].first ? '0 : out_offset_r;

    if (o_byte[0].valid && o_byte[0].first) begin
      leave_committed = started_r != committed_r;
      leave_in_frame  = !out_open_r;
      if (started_r == i_watch) leave_context = kept_r && o_ctx == kept_ctx_r;
    end else if (o_byte[0].valid) begin
      leave_in_frame = out_open_r;
    end
    if (o_byte[1].valid && !o_byte[0].valid) leave_in_frame = 1'b0;
    if (o_byte[1].valid && (o_byte[1].first || o_byte[0].last)) leave_in_frame = 1'b0;

    for (int s = 0; s < 2; s++) begin
      if (o_byte[s].valid && out_frame == i_watch && kept_r) begin
        // An FEC frame's bytes may be corrected on the way
        if (offset + OFFSET_W'(s) == i_watch_byte && kept_seen_r && !kept_ctx_r.fec)
          leave_byte = o_byte[s].data == kept_byte_r;
        if (o_byte[s].last) leave_length = offset + OFFSET_W'(s) + 1'b1 == kept_length_r;
      end
    end

    // Plain frames are read as soon as they are committed
    read_busy = idle_r < $bits(idle_r)'(IDLE_MAX);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= '0;
      finished_r <= '0;
      out_open_r <= 1'b0;
      out_offset_r <= '0;
      idle_r <= '0;
    end else begin
      if (o_byte[0].valid && o_byte[0].first) started_r <= started_r + 1'b1;
      if (o_byte[0].valid) begin
        out_offset_r <= (o_byte[0].first ? '0 : out_offset_r) + OFFSET_W'(o_byte[0].valid) + OFFSET_W'(o_byte[1].valid);
        out_open_r <= !(o_byte[0].last || (o_byte[1].valid && o_byte[1].last));
        if (o_byte[0].last || (o_byte[1].valid && o_byte[1].last)) finished_r <= finished_r + 1'b1;
      end
      if (!i_plain_only || o_byte[0].valid || finished_r == committed_r) idle_r <= '0;
      else if (idle_r != $bits(idle_r)'(IDLE_MAX)) idle_r <= idle_r + 1'b1;
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_leave_committed : assert (leave_committed);
      a_leave_in_frame : assert (leave_in_frame);
      a_leave_context : assert (leave_context);
      a_leave_byte : assert (leave_byte);
      a_leave_length : assert (leave_length);
      a_read_busy : assert (read_busy);

      c_watched_left : cover (o_byte[0].valid && o_byte[0].last && out_frame == i_watch && kept_r);
      c_buffer_drop : cover (o_evt[EV_US1G_BUF_DROP]);
      c_third_frame : cover (o_byte[0].valid && o_byte[0].first && started_r == INDEX_W'(2));
    end
  end
`else
  a_leave_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave_committed)
  else $error("order check: frame %0d leaves, %0d committed", started_r, committed_r);

  a_leave_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave_in_frame)
  else $error("order check: bytes out of frame order");

  a_leave_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave_context)
  else
    $error(
        "order check: frame %0d leaves with context %h, arrived with %h",
        started_r,
        o_ctx,
        kept_ctx_r
    );

  a_leave_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave_byte)
  else $error("order check: frame %0d byte %0d changed", i_watch, i_watch_byte);

  a_leave_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave_length)
  else $error("order check: frame %0d leaves with another length", i_watch);

  a_read_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_busy)
  else $error("order check: the read idles with a plain frame committed");
`endif

endmodule
