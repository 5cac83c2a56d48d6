// 1G client frames packed into beats and held whole in the MAC's output FIFO.
module bat_us1g_mac_buf
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  [ 1:0] i_count,
    input logic  [15:0] i_data,
    input logic         i_close,
    input logic         i_mpcp,
    input llid_t        i_link,
    input logic         i_disc,

    input  logic i_decide,
    input  logic i_deliver,
    input  logic i_err,
    output logic o_fits,

    output us1g_beat_t o_us1g_beat,
    output logic       o_us1g_beat_valid,
    input  logic       i_us1g_beat_ready,
    output logic       o_us1g_frame
);

  localparam int BEAT_BYTES = AXIS_KEEP_W;
  localparam int FCS_BYTES = 4;
  // A full beat leaves the packer only when more than an FCS follows it, so
  // the last client beat is always built at the frame end.
  localparam int HOLD_BYTES = BEAT_BYTES + FCS_BYTES + 1;
  localparam int ACC_BYTES = HOLD_BYTES + 1;
  localparam int ACC_W = $clog2(ACC_BYTES + 1);
  localparam int DEPTH = US_OUT_FIFO_BEATS;
  localparam int PTR_W = $clog2(DEPTH) + 1;
  localparam int ADDR_W = PTR_W - 1;
  localparam int FRAMES_W = PTR_W;
  localparam int SKID_DEPTH = 4;
  localparam int COUNT_W = $clog2(BEAT_BYTES);

  typedef logic [PTR_W-1:0] ptr_t;

  typedef struct packed {
    logic [AXIS_W-1:0]  data;
    logic [COUNT_W-1:0] count_m1;  // bytes in the beat less one
    logic               last;
    logic               err;
    llid_t              link;
    logic               disc;
  } ram_beat_t;

  localparam int RAM_W = $bits(ram_beat_t);

  function automatic ptr_t span(input ptr_t to, input ptr_t from);
    return to - from;
  endfunction

  function automatic ptr_t room(input ptr_t wr, input ptr_t rd);
    return ptr_t'(DEPTH) - span(wr, rd);
  endfunction

  // PACKER
  // The closed frame's bytes stay in the accumulator until its beats are
  // written, 2 cycles after the close. The next frame brings its first
  // client byte 4 cycles after its close at the earliest.
  logic [ACC_BYTES-1:0][7:0] acc_r;
  logic [ACC_W-1:0] fill_r;
  logic overflow_r;  // a beat of the open frame found no room
  logic pending_r;  // closed, waiting for the decision
  logic [ACC_W-1:0] end_bytes_r;  // client bytes of the closed frame in the accumulator
  llid_t end_link_r;
  logic end_disc_r;
  logic end_err_r;
  logic second_r;  // second end beat goes in now
  logic commit_r;  // the frame's last beat is in
  ptr_t wr_ptr_r;
  ptr_t base_r;  // first beat of the open frame
  ptr_t commit_ptr_r;  // end of the frames the reader may take
  ptr_t rd_ptr_r;
  ptr_t taken_ptr_r;  // beats the client has taken

  logic [ACC_BYTES-1:0][7:0] acc;
  logic [ACC_W-1:0] fill;
  logic overflow;
  logic two;
  logic wr_en;
  logic mid_write;
  logic end_write;
  logic [ADDR_W-1:0] wr_addr;
  ram_beat_t wr_beat;

  assign two = end_bytes_r > ACC_W'(BEAT_BYTES);
  // Beats in the read stage count against the room, so the unit holds at most
  // DEPTH beats from the frame being written to the client.
  assign o_fits = !overflow_r && room(wr_ptr_r, taken_ptr_r) >= ptr_t'(two ? 2 : 1);

  always_comb begin
    acc = acc_r;
    fill = fill_r;
    overflow = overflow_r;
    mid_write = 1'b0;
    end_write = 1'b0;
    wr_en = 1'b0;
    wr_addr = wr_ptr_r[ADDR_W-1:0];
    wr_beat = '0;
    wr_beat.link = i_link;
    wr_beat.disc = i_disc;

    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < ACC_BYTES; p++) begin
        if (i < int'(i_count) && int'(fill_r) + i == p) acc[p] = i_data[8*i+:8];
      end
    end
    fill = fill_r + ACC_W'(i_count);

    // One full beat inside a frame
    // An MPCP frame is neither written nor marked, so a full FIFO never drops
    // it. Its EtherType is known 7 client bytes before its first full beat.
    if (!i_close && fill >= ACC_W'(HOLD_BYTES)) begin
      if (!i_mpcp && !overflow_r && room(wr_ptr_r, taken_ptr_r) != '0) begin
        wr_en = 1'b1;
        mid_write = 1'b1;
        wr_beat.data = acc[BEAT_BYTES-1:0];
        wr_beat.count_m1 = COUNT_W'(BEAT_BYTES - 1);
      end else if (!i_mpcp) begin
        overflow = 1'b1;
      end
      acc  = acc >> (8 * BEAT_BYTES);
      fill = fill - ACC_W'(BEAT_BYTES);
    end

    // Frame end: the client bytes make one or two beats
    if (i_decide && i_deliver) begin
      wr_en = 1'b1;
      end_write = 1'b1;
      wr_beat.data = acc_r[BEAT_BYTES-1:0];
      wr_beat.count_m1 = two ? COUNT_W'(BEAT_BYTES - 1) : COUNT_W'(end_bytes_r - 1'b1);
      wr_beat.last = !two;
      wr_beat.err = i_err;
      wr_beat.link = end_link_r;
      wr_beat.disc = end_disc_r;
    end

    if (second_r) begin
      wr_en = 1'b1;
      wr_addr = ADDR_W'(base_r - 1'b1);
      wr_beat = '0;
      wr_beat.data = AXIS_W'(acc_r[ACC_BYTES-1:BEAT_BYTES]);
      wr_beat.count_m1 = COUNT_W'(end_bytes_r - ACC_W'(BEAT_BYTES) - 1'b1);
      wr_beat.last = 1'b1;
      wr_beat.err = end_err_r;
      wr_beat.link = end_link_r;
      wr_beat.disc = end_disc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r       <= '0;
      overflow_r   <= 1'b0;
      pending_r    <= 1'b0;
      second_r     <= 1'b0;
      commit_r     <= 1'b0;
      wr_ptr_r     <= '0;
      base_r       <= '0;
      commit_ptr_r <= '0;
    end else begin
      fill_r     <= i_close ? '0 : fill;
      overflow_r <= overflow;
      second_r   <= 1'b0;
      commit_r   <= 1'b0;

      if (mid_write) wr_ptr_r <= wr_ptr_r + 1'b1;

      if (i_close) pending_r <= 1'b1;

      if (i_decide) begin
        pending_r  <= 1'b0;
        overflow_r <= 1'b0;
        if (i_deliver) begin
          second_r <= two;
          commit_r <= 1'b1;
          wr_ptr_r <= wr_ptr_r + ptr_t'(two ? 2 : 1);
          base_r   <= wr_ptr_r + ptr_t'(two ? 2 : 1);
        end else begin
          wr_ptr_r <= base_r;
        end
      end

      if (commit_r) commit_ptr_r <= base_r;
    end
  end

  always_ff @(posedge i_clk) begin
    acc_r <= acc;
    if (i_close) begin
      end_bytes_r <= fill - ACC_W'(FCS_BYTES);
      end_link_r  <= i_link;
      end_disc_r  <= i_disc;
    end
    if (i_decide) end_err_r <= i_err;
  end

  // BEAT RAM
  logic rd_issue;
  logic rd_issue_r;
  logic [RAM_W-1:0] rd_data;

  bat_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_beat),
      .i_rd_en  (rd_issue),
      .i_rd_addr(rd_ptr_r[ADDR_W-1:0]),
      .o_rd_data(rd_data)
  );

  // READ SIDE
  logic skid_ready;
  logic skid_valid;
  ram_beat_t skid_beat;
  logic [$clog2(SKID_DEPTH+1)-1:0] skid_level;
  logic pop;
  logic [FRAMES_W-1:0] frames_r;  // committed frames not wholly taken

  assign rd_issue = commit_ptr_r != rd_ptr_r && 32'(skid_level) + 32'(rd_issue_r) < SKID_DEPTH;

  bat_fifo #(
      .WIDTH(RAM_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_issue_r),
      .i_data (rd_data),
      .o_ready(skid_ready),
      .o_valid(skid_valid),
      .o_data (skid_beat),
      .i_ready(i_us1g_beat_ready),
      .o_level(skid_level)
  );

  assign pop = skid_valid && i_us1g_beat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r    <= '0;
      rd_issue_r  <= 1'b0;
      taken_ptr_r <= '0;
    end else begin
      rd_issue_r <= rd_issue;
      if (rd_issue) rd_ptr_r <= rd_ptr_r + 1'b1;
      if (pop) taken_ptr_r <= taken_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_r <= '0;
    end else begin
      frames_r <= frames_r + FRAMES_W'(commit_r) - FRAMES_W'(pop && skid_beat.last);
    end
  end

  // OUTPUT
  assign o_us1g_beat_valid = skid_valid;
  assign o_us1g_frame = frames_r != '0;

  always_comb begin
    o_us1g_beat      = '0;
    o_us1g_beat.data = skid_beat.data;
    o_us1g_beat.keep = skid_beat.last ? AXIS_KEEP_W'((17'd2 << skid_beat.count_m1) - 17'd1) : '1;
    o_us1g_beat.last = skid_beat.last;
    o_us1g_beat.link = skid_beat.link;
    o_us1g_beat.disc = skid_beat.disc;
    o_us1g_beat.err  = skid_beat.last && skid_beat.err;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) span(
      rd_ptr_r, taken_ptr_r
  ) <= span(
      commit_ptr_r, taken_ptr_r
  ) && span(
      commit_ptr_r, taken_ptr_r
  ) <= span(
      base_r, taken_ptr_r
  ) && span(
      base_r, taken_ptr_r
  ) <= span(
      wr_ptr_r, taken_ptr_r
  ) && span(
      wr_ptr_r, taken_ptr_r
  ) <= ptr_t'(DEPTH))
  else $error("bat_us1g_mac_buf: pointers out of order");

  a_read_stage_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(span(
      rd_ptr_r, taken_ptr_r
  )) == 32'(skid_level) + 32'(rd_issue_r))
  else $error("bat_us1g_mac_buf: read stage count disagrees with the pointers");

  a_mpcp_not_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mpcp |-> !wr_en && !overflow)
  else $error("bat_us1g_mac_buf: MPCP frame written or marked");

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {second_r, end_write, mid_write}
  ))
  else $error("bat_us1g_mac_buf: two RAM writes in one cycle");

  a_end_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pending_r || second_r) |-> i_count == '0 && !i_close)
  else $error("bat_us1g_mac_buf: next frame's bytes before the closed frame's beats were written");

  a_decide_follows_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close |=> i_decide)
  else $error("bat_us1g_mac_buf: no decision in the cycle after a close");

  a_decide_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decide |-> pending_r)
  else $error("bat_us1g_mac_buf: decision without a closed frame");

  a_deliver_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deliver |-> i_decide && o_fits)
  else $error("bat_us1g_mac_buf: frame delivered without room");

  a_end_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close |-> fill > ACC_W'(FCS_BYTES) && fill <= ACC_W'(ACC_BYTES))
  else $error("bat_us1g_mac_buf: frame end holds %0d bytes", fill);

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r < ACC_W'(HOLD_BYTES))
  else $error("bat_us1g_mac_buf: packer holds a whole beat at a cycle end");

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue_r |-> skid_ready)
  else $error("bat_us1g_mac_buf: read returned to a full skid buffer");

  a_beat_of_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_us1g_beat_valid |-> o_us1g_frame)
  else $error("bat_us1g_mac_buf: beat offered with no committed frame");

  a_frames_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frames_r <= FRAMES_W'(DEPTH))
  else $error("bat_us1g_mac_buf: committed frame count out of range");

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_us1g_beat_valid && !i_us1g_beat_ready |=> o_us1g_beat_valid && $stable(
      o_us1g_beat
  ))
  else $error("bat_us1g_mac_buf: beat changed before it was taken");
`endif

endmodule
