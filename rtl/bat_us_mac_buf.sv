// Upstream client frames packed into beats and stored whole before they leave.
module bat_us_mac_buf
  import bat_pkg::*;
  import bat_us1g_pkg::*;
  import bat_us_mac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep_busy,

    input pblk_t [SLOTS-1:0] i_pblk,

    // Committed frames of the 1G output FIFO
    input  us1g_beat_t i_beat1g,
    input  logic       i_beat1g_valid,
    output logic       o_beat1g_ready,
    input  logic       i_frame1g,

    output logic [     AXIS_W-1:0] o_tdata,
    output logic [AXIS_KEEP_W-1:0] o_tkeep,
    output logic                   o_tlast,
    output logic [AXIS_USER_W-1:0] o_tuser,
    output logic                   o_tvalid,
    input  logic                   i_tready,

    output logic o_evt_overflow,
    output logic o_evt_frame,
    output logic o_evt_marked,

    output link_evt_t o_link_overflow,
    output link_evt_t o_link_deliver
);

  localparam int BEAT_BYTES = AXIS_KEEP_W;
  localparam int FCS_BYTES = 4;
  // A full beat leaves the packer only when more than an FCS follows it, so
  // the last client beat is always built at the frame end.
  localparam int HOLD_BYTES = BEAT_BYTES + FCS_BYTES + 1;
  localparam int ACC_BYTES = HOLD_BYTES - 1 + SLOTS * BYTES_PER_BLK;
  localparam int ACC_W = $clog2(ACC_BYTES + 1);
  localparam int DEPTH = US_OUT_FIFO_BEATS;
  localparam int PTR_W = $clog2(DEPTH) + 1;
  localparam int ADDR_W = PTR_W - 1;
  localparam int SKID_DEPTH = 4;

  typedef logic [PTR_W-1:0] ptr_t;

  typedef struct packed {
    logic [AXIS_W-1:0] data;
    logic [3:0]        count_m1;  // bytes in the beat less one
    logic              last;
    logic              err;
    llid_t             link;
    logic              disc;
  } beat_t;

  localparam int BEAT_W = $bits(beat_t);

  function automatic ptr_t span(input ptr_t to, input ptr_t from);
    return to - from;
  endfunction

  function automatic ptr_t room(input ptr_t wr, input ptr_t rd);
    return ptr_t'(DEPTH) - span(wr, rd);
  endfunction

  // PACKER
  // The RAM takes one beat a cycle. A frame end that makes two beats writes
  // the second in the next cycle, before the next frame can fill a beat, and
  // the reader sees the frame only once both are written.
  logic [ACC_BYTES-1:0][7:0] acc_r;
  logic [ACC_W-1:0] fill_r;
  logic overflow_r;  // the open frame found no room
  ptr_t wr_ptr_r;
  ptr_t base_r;  // first beat of the open frame
  ptr_t commit_r;  // end of the frames the reader may take
  ptr_t rd_ptr_r;
  logic second_r;
  beat_t second_beat_r;

  logic [ACC_BYTES-1:0][7:0] acc;
  logic [ACC_W-1:0] fill;
  logic overflow;
  ptr_t wr_ptr;
  ptr_t base;
  ptr_t commit;
  logic second;
  beat_t second_beat;
  logic wr_en;
  logic end_write;
  logic beat_write;
  logic [ADDR_W-1:0] wr_addr;
  beat_t wr_beat;
  logic evt_overflow;
  llid_t overflow_link;
  logic overflow_disc;

  always_comb begin
    logic [5:0] client;
    logic two;
    acc = acc_r;
    fill = fill_r;
    overflow = overflow_r;
    wr_ptr = wr_ptr_r;
    base = base_r;
    commit = commit_r;
    second = 1'b0;
    second_beat = second_beat_r;
    wr_en = 1'b0;
    end_write = 1'b0;
    beat_write = 1'b0;
    wr_addr = wr_ptr_r[ADDR_W-1:0];
    wr_beat = '0;
    evt_overflow = 1'b0;
    overflow_link = '0;
    overflow_disc = 1'b0;
    client = '0;
    two = 1'b0;

    if (second_r) begin
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(base_r - 1'b1);
      wr_beat = second_beat_r;
      commit  = base_r;
    end

    for (int s = 0; s < SLOTS; s++) begin
      if (i_pblk[s].reset) begin
        fill = '0;
        overflow = 1'b0;
        wr_ptr = base;
      end

      for (int p = 0; p < ACC_BYTES; p++) begin
        for (int i = 0; i < BYTES_PER_BLK; i++) begin
          if (i < int'(i_pblk[s].count) && int'(fill) + i == p) acc[p] = i_pblk[s].data[8*i+:8];
        end
      end
      fill = fill + ACC_W'(i_pblk[s].count);

      // Frame end: the bytes before the FCS make one or two beats
      if (i_pblk[s].close) begin
        client = fill - 6'(FCS_BYTES);
        two = client > 6'(BEAT_BYTES);
        if (i_pblk[s].deliver) begin
          if (!overflow && room(wr_ptr, rd_ptr_r) >= ptr_t'(two ? 2 : 1)) begin
            wr_en = 1'b1;
            end_write = 1'b1;
            wr_addr = wr_ptr[ADDR_W-1:0];
            wr_beat.data = acc[BEAT_BYTES-1:0];
            wr_beat.count_m1 = two ? 4'(BEAT_BYTES - 1) : 4'(client - 6'd1);
            wr_beat.last = !two;
            wr_beat.err = i_pblk[s].err;
            wr_beat.link = i_pblk[s].link;
            wr_beat.disc = i_pblk[s].disc;
            second = two;
            second_beat.data = acc[BEAT_BYTES+:BEAT_BYTES];
            second_beat.count_m1 = 4'(client - 6'(BEAT_BYTES) - 6'd1);
            second_beat.last = 1'b1;
            second_beat.err = i_pblk[s].err;
            second_beat.link = i_pblk[s].link;
            second_beat.disc = i_pblk[s].disc;
            base = wr_ptr + ptr_t'(two ? 2 : 1);
            if (!two) commit = base;
          end else begin
            evt_overflow  = 1'b1;
            overflow_link = i_pblk[s].link;
            overflow_disc = i_pblk[s].disc;
          end
        end
        wr_ptr = base;
        fill = '0;
        overflow = 1'b0;
      end
    end

    // One full beat a cycle inside a frame
    if (fill >= ACC_W'(HOLD_BYTES)) begin
      if (!overflow && room(wr_ptr, rd_ptr_r) != '0) begin
        wr_en = 1'b1;
        beat_write = 1'b1;
        wr_addr = wr_ptr[ADDR_W-1:0];
        wr_beat = '0;
        wr_beat.data = acc[BEAT_BYTES-1:0];
        wr_beat.count_m1 = 4'(BEAT_BYTES - 1);
        wr_beat.link = i_pblk[SLOTS-1].link;
        wr_beat.disc = i_pblk[SLOTS-1].disc;
        wr_ptr = wr_ptr + 1'b1;
      end else begin
        overflow = 1'b1;
      end
      acc  = acc >> (8 * BEAT_BYTES);
      fill = fill - ACC_W'(BEAT_BYTES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r         <= '0;
      fill_r        <= '0;
      overflow_r    <= 1'b0;
      wr_ptr_r      <= '0;
      base_r        <= '0;
      commit_r      <= '0;
      second_r      <= 1'b0;
      second_beat_r <= '0;
    end else begin
      acc_r         <= acc;
      fill_r        <= fill;
      overflow_r    <= overflow;
      wr_ptr_r      <= wr_ptr;
      base_r        <= base;
      commit_r      <= commit;
      second_r      <= second;
      second_beat_r <= second_beat;
    end
  end

  // BEAT RAM
  logic rd_issue;
  logic rd_issue_r;
  logic [BEAT_W-1:0] rd_data;

  bat_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_W)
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
  logic sel1g;  // the client stream serves the 1G FIFO
  logic skid_ready;
  logic skid_valid;
  beat_t skid_beat;
  logic [2:0] skid_level;
  logic pop;

  assign rd_issue = commit_r != rd_ptr_r && 32'(skid_level) + 32'(rd_issue_r) < SKID_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r   <= '0;
      rd_issue_r <= 1'b0;
    end else begin
      rd_issue_r <= rd_issue;
      if (rd_issue) rd_ptr_r <= rd_ptr_r + 1'b1;
    end
  end

  bat_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_issue_r),
      .i_data (rd_data),
      .o_ready(skid_ready),
      .o_valid(skid_valid),
      .o_data (skid_beat),
      .i_ready(i_tready && !i_sweep_busy && !sel1g),
      .o_level(skid_level)
  );

  // SOURCE CHOICE
  // Whole frames are taken in turn. At a frame boundary the source not
  // served last goes first when it holds a committed frame. The choice is
  // kept once a first beat is offered, so the offer holds until taken.
  logic have10g;
  logic prefer1g;
  logic in_frame_r;
  logic offered_r;
  logic cur1g_r;
  logic last1g_r;

  assign have10g = skid_valid || commit_r != rd_ptr_r;
  assign prefer1g = last1g_r ? i_frame1g && !have10g : i_frame1g;
  assign sel1g = (in_frame_r || offered_r) ? cur1g_r : prefer1g;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      offered_r  <= 1'b0;
      cur1g_r    <= 1'b0;
      last1g_r   <= 1'b0;
    end else begin
      offered_r <= o_tvalid && !i_tready;
      if (o_tvalid) cur1g_r <= sel1g;
      if (pop) in_frame_r <= !o_tlast;
      if (pop && o_tlast) last1g_r <= sel1g;
    end
  end

  // CLIENT STREAM
  logic [4:0] beat_bytes;
  logic beat_err;
  logic beat_disc;
  llid_t beat_link;

  assign o_beat1g_ready = i_tready && !i_sweep_busy && sel1g;
  assign o_tvalid = (sel1g ? i_beat1g_valid : skid_valid) && !i_sweep_busy;

  always_comb begin
    if (sel1g) begin
      o_tdata    = i_beat1g.data;
      o_tlast    = i_beat1g.last;
      o_tkeep    = i_beat1g.keep;
      beat_err   = i_beat1g.err;
      beat_disc  = i_beat1g.disc;
      beat_link  = i_beat1g.link;
      o_tuser    = {i_beat1g.last && i_beat1g.err, 1'b0, i_beat1g.link};
      beat_bytes = '0;
      for (int i = 0; i < AXIS_KEEP_W; i++) beat_bytes = beat_bytes + 5'(i_beat1g.keep[i]);
    end else begin
      o_tdata    = skid_beat.data;
      o_tlast    = skid_beat.last;
      o_tkeep    = skid_beat.last ? AXIS_KEEP_W'((17'd2 << skid_beat.count_m1) - 17'd1) : '1;
      beat_err   = skid_beat.err;
      beat_disc  = skid_beat.disc;
      beat_link  = skid_beat.link;
      o_tuser    = {skid_beat.last && skid_beat.err, 1'b0, skid_beat.link};
      beat_bytes = 5'(skid_beat.count_m1) + 5'd1;
    end
  end

  assign pop = o_tvalid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt_overflow <= 1'b0;
      o_evt_frame    <= 1'b0;
      o_evt_marked   <= 1'b0;
    end else begin
      o_evt_overflow <= evt_overflow;
      o_evt_frame    <= pop && o_tlast;
      o_evt_marked   <= pop && o_tlast && beat_err;
    end
  end

  // PER-LINK EVENTS
  // A delivered frame carries its bytes from DA to FCS, counted beat by beat
  // as the client takes them.
  logic [FRAME_BYTES_W-1:0] taken_bytes_r;
  logic [FRAME_BYTES_W-1:0] taken_bytes;

  assign taken_bytes = taken_bytes_r + FRAME_BYTES_W'(beat_bytes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_bytes_r   <= '0;
      o_link_overflow <= '0;
      o_link_deliver  <= '0;
    end else begin
      if (pop) taken_bytes_r <= o_tlast ? '0 : taken_bytes;

      o_link_overflow.valid  <= evt_overflow && !overflow_disc;
      o_link_overflow.link   <= overflow_link;
      o_link_overflow.cnt    <= MIB_US_OVERFLOW_DROP;
      o_link_overflow.inc    <= 3'd1;
      o_link_overflow.bytes  <= '0;
      o_link_overflow.marked <= 1'b0;

      o_link_deliver.valid  <= pop && o_tlast && !beat_disc;
      o_link_deliver.link   <= beat_link;
      o_link_deliver.cnt    <= MIB_US_FRAMES;
      o_link_deliver.inc    <= 3'd1;
      o_link_deliver.bytes  <= taken_bytes + FRAME_BYTES_W'(FCS_BYTES);
      o_link_deliver.marked <= beat_err;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) span(
      commit_r, rd_ptr_r
  ) <= span(
      base_r, rd_ptr_r
  ) && span(
      base_r, rd_ptr_r
  ) <= span(
      wr_ptr_r, rd_ptr_r
  ) && span(
      wr_ptr_r, rd_ptr_r
  ) <= ptr_t'(DEPTH))
  else $error("bat_us_mac_buf: pointers out of order");

  a_commit_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r != base_r |-> second_r)
  else $error("bat_us_mac_buf: commit behind the frame base without a second beat");

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {second_r, end_write, beat_write}
  ))
  else $error("bat_us_mac_buf: two RAM writes in one cycle");

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue_r |-> skid_ready)
  else $error("bat_us_mac_buf: read returned to a full skid buffer");

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r < ACC_W'(HOLD_BYTES))
  else $error("bat_us_mac_buf: packer holds a whole beat at a cycle end");

  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      {o_tdata, o_tkeep, o_tlast, o_tuser}
  ))
  else $error("bat_us_mac_buf: client beat changed before it was taken");

  a_1g_offer_has_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat1g_valid |-> i_frame1g)
  else $error("bat_us_mac_buf: 1G beat offered without a committed frame");

  a_no_beat_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_busy |-> !o_tvalid)
  else $error("bat_us_mac_buf: beat offered during the sweep");
`endif

endmodule
