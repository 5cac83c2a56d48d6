// 1.25 Gb/s frame buffer and FEC decoder: frames stored, decoded and read out in arrival order.
module bat_us1g_fec
  import bat_pkg::*;
  import bat_us1g_pkg::*;
  import bat_us1g_fec_pkg::*;
#(
    parameter int BUF_WORDS = 2048,  // two bytes a word
    parameter int FRAME_QUEUE = 32,
    parameter int STORE_ENTRIES = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input us1g_byte_t [1:0] i_byte,
    input us1g_ctx_t        i_ctx,

    output us1g_fec_byte_t [1:0] o_byte,
    output us1g_ctx_t            o_ctx,
    output us1g_drop_t           o_code_drop,
    output us1g_fec_evt_t        o_evt,
    output logic           [3:0] o_sym1g
);

  localparam int ADDR_W = $clog2(BUF_WORDS);
  localparam int PTR_W = ADDR_W + 1;  // with the wrap bit
  localparam int COUNT_W = 11;  // bytes of a frame, up to 2,008
  localparam int STORE_LEVEL_W = $clog2(STORE_ENTRIES + 1);
  localparam int QUEUE_LEVEL_W = $clog2(FRAME_QUEUE + 1);
  localparam int PAIR_W = 4;
  localparam logic [US1G_LEN_W-1:0] BLOCK_LAST = US1G_LEN_W'(US1G_RS_K - 1);

  // Committed frame
  typedef struct packed {
    us1g_ctx_t          ctx;
    logic [PTR_W-1:0]   start;   // first word
    logic [COUNT_W-1:0] length;  // m
    logic               decode;  // FEC frame with m of 71 or more
  } entry_t;

  // INPUT SIDE

  logic opening;
  logic open_r;  // a frame has begun and not ended
  logic [1:0] ends;
  logic frame_end;
  logic end_bad;
  us1g_ctx_t ctx_r;
  us1g_ctx_t ctx_now;
  logic data_done_r;
  logic [1:0] stored;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic data_end;

  // A byte with no frame open starts one of its own. Only a carrier of last
  // can do so, and it must not roll back the frame before.
  assign opening = i_byte[0].valid && (i_byte[0].first || !open_r);
  assign ctx_now = i_byte[0].valid && i_byte[0].first ? i_ctx : ctx_r;

  always_comb begin
    for (int s = 0; s < 2; s++) ends[s] = i_byte[s].valid && i_byte[s].last;
    frame_end = ends != '0;
    end_bad = ends[1] ? i_byte[1].bad : i_byte[0].bad;

    // Parity is not stored, and after data_last only a byte carrying last can come
    stored[0] = i_byte[0].valid && !i_byte[0].parity && (opening || !data_done_r);
    stored[1] = i_byte[1].valid && !i_byte[1].parity && !i_byte[0].data_last && (opening || !data_done_r);
    count_nxt = (opening ? '0 : count_r) + COUNT_W'(stored[0]) + COUNT_W'(stored[1]);
    data_end = (stored[0] && i_byte[0].data_last) || (stored[1] && i_byte[1].data_last);
  end

  // BYTE PACKING
  // A word is taken from the buffer when its first byte arrives and written
  // when its second does. The data's last word, when it holds one byte, is
  // written in the next cycle, because its cycle may already write one.
  logic [PTR_W-1:0] write_r;  // next free word
  logic [PTR_W-1:0] base_r;  // first word of the frame
  logic [PTR_W-1:0] read_ptr_r;  // next word to read
  logic half_r;  // a byte waits for its pair
  logic [7:0] half_data_r;
  logic overflow_r;
  logic take_word;
  logic full_now;
  logic overflow_now;
  logic pending;
  logic word_write;
  logic [15:0] word_data;
  logic [ADDR_W-1:0] word_addr;
  logic half_nxt;
  logic [7:0] half_data_nxt;
  logic [ADDR_W-1:0] half_addr;
  logic tail_r;
  logic [ADDR_W-1:0] tail_addr_r;
  logic [7:0] tail_data_r;

  always_comb begin
    pending = half_r && !opening;

    // A new word opens with the byte at an even offset
    take_word = pending ? stored[1] : stored[0];
    full_now = write_r - read_ptr_r == PTR_W'(BUF_WORDS);
    overflow_now = (opening ? 1'b0 : overflow_r) || (take_word && full_now);

    word_write = 1'b0;
    word_addr = write_r[ADDR_W-1:0];
    word_data = {i_byte[1].data, i_byte[0].data};
    half_nxt = 1'b0;
    half_data_nxt = 8'h00;
    if (pending) begin
      word_write = stored[0];
      word_addr = write_r[ADDR_W-1:0] - 1'b1;
      word_data = {i_byte[0].data, half_data_r};
      half_nxt = stored[0] ? stored[1] : 1'b1;
      half_data_nxt = stored[0] ? i_byte[1].data : half_data_r;
    end else begin
      word_write = stored[1];
      half_nxt = stored[0] && !stored[1];
      half_data_nxt = i_byte[0].data;
    end
    word_write = word_write && !overflow_now;
    half_addr  = take_word ? write_r[ADDR_W-1:0] : write_r[ADDR_W-1:0] - 1'b1;
  end

  // FRAME DECISION
  // Made with the frame's last byte and seen at the ports one cycle later
  logic queue_full;
  logic code_drop;
  logic buffer_drop;
  logic commit;
  logic [US1G_FRAME_NO_W-1:0] frame_no;
  logic frame_fec;
  logic decode_r;
  logic commit_r;
  entry_t commit_entry_r;
  logic [QUEUE_LEVEL_W-1:0] queue_level;
  logic queue_ready;

  assign frame_fec = i_byte[0].valid && i_byte[0].first ? i_ctx.fec : open_r && ctx_r.fec;
  assign queue_full = !queue_ready || (commit_r && 32'(queue_level) == FRAME_QUEUE - 1);
  assign code_drop = frame_end && end_bad;
  assign buffer_drop = frame_end && !end_bad && (overflow_now || queue_full);
  assign commit = frame_end && !end_bad && !overflow_now && !queue_full;

  always_ff @(posedge i_clk) begin
    if (i_byte[0].valid && i_byte[0].first) ctx_r <= i_ctx;
    if (opening) base_r <= write_r;
    half_data_r <= half_data_nxt;
    commit_entry_r <= '{
        ctx: ctx_now,
        start: opening ? write_r : base_r,
        length: count_nxt,
        decode: data_end ? frame_fec && count_nxt >= COUNT_W'(US1G_DECODE_MIN) : decode_r
    };
    tail_addr_r <= half_addr;
    tail_data_r <= half_data_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
      open_r <= 1'b0;
      half_r <= 1'b0;
      overflow_r <= 1'b0;
      data_done_r <= 1'b0;
      count_r <= '0;
      decode_r <= 1'b0;
      tail_r <= 1'b0;
      commit_r <= 1'b0;
      o_code_drop <= '0;
    end else begin
      if (opening || stored != '0) count_r <= count_nxt;
      if (opening) open_r <= 1'b1;
      if (frame_end) open_r <= 1'b0;
      overflow_r <= overflow_now;
      if (opening) data_done_r <= 1'b0;
      if (data_end) data_done_r <= 1'b1;
      if (opening) decode_r <= 1'b0;
      if (data_end) decode_r <= frame_fec && count_nxt >= COUNT_W'(US1G_DECODE_MIN);

      // The words of a rolled-back frame are free again
      if (frame_end && !commit) write_r <= opening ? write_r : base_r;
      else if (take_word && !overflow_now) write_r <= write_r + 1'b1;

      half_r <= half_nxt && !frame_end && !data_end;
      tail_r <= half_nxt && data_end && !overflow_now && !(frame_end && !commit);
      commit_r <= commit;

      o_code_drop.valid <= code_drop;
      o_code_drop.llid <= code_drop ? ctx_now.llid : '0;
      o_code_drop.disc <= code_drop && ctx_now.disc;
    end
  end

  // FRAME BUFFER
  logic ram_write;
  logic [ADDR_W-1:0] ram_write_addr;
  logic [15:0] ram_write_data;
  logic ram_read;
  logic [15:0] ram_read_data;

  // Enables are held off in reset, when the pointers are not yet known
  assign ram_write = i_rst_n && (word_write || tail_r);
  assign ram_write_addr = tail_r ? tail_addr_r : word_addr;
  assign ram_write_data = tail_r ? {8'h00, tail_data_r} : word_data;

  bat_ram_2p #(
      .DEPTH(BUF_WORDS),
      .WIDTH(16)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (ram_write),
      .i_wr_addr(ram_write_addr),
      .i_wr_data(ram_write_data),
      .i_rd_en  (ram_read),
      .i_rd_addr(read_ptr_r[ADDR_W-1:0]),
      .o_rd_data(ram_read_data)
  );

  // FRAME QUEUE
  logic   queue_valid;
  entry_t head;
  logic   queue_pop;

  bat_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FRAME_QUEUE)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(commit_r),
      .i_data (commit_entry_r),
      .o_ready(queue_ready),
      .o_valid(queue_valid),
      .o_data (head),
      .i_ready(queue_pop),
      .o_level(queue_level)
  );

  // DECODER

  logic [1:0] check_valid;
  logic [1:0][7:0] check_data;
  logic check_start;
  logic check_last;
  logic [US1G_LEN_W-1:0] check_length;
  logic [US1G_TAG_W-1:0] check_tag;
  logic check_abort;

  bat_us1g_fec_enc u_enc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_byte    (i_byte),
      .i_fec     (i_ctx.fec),
      .o_frame_no(frame_no),
      .o_valid   (check_valid),
      .o_data    (check_data),
      .o_start   (check_start),
      .o_last    (check_last),
      .o_length  (check_length),
      .o_tag     (check_tag),
      .o_abort   (check_abort)
  );

  logic record_valid;
  us1g_corr_t record;
  logic [US1G_TAG_W-1:0] record_tag;
  logic record_ready;
  logic [$clog2(US1G_CW_QUEUE + 1)-1:0] codeword_level;

  bat_us1g_fec_dec u_dec (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (check_valid),
      .i_data       (check_data),
      .i_start      (check_start),
      .i_last       (check_last),
      .i_length     (check_length),
      .i_tag        (check_tag),
      .i_abort      (check_abort),
      .o_valid      (record_valid),
      .o_corr       (record),
      .o_tag        (record_tag),
      .i_ready      (record_ready),
      .o_queue_level(codeword_level)
  );

  us1g_corr_t [1:0] store_head;
  logic [STORE_LEVEL_W-1:0] store_level;
  logic [1:0] store_free;

  bat_us1g_fec_store #(
      .ENTRIES(STORE_ENTRIES)
  ) u_store (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run_start     (check_start),
      .i_run_tag       (check_tag),
      .i_run_abort     (check_abort),
      .i_valid         (record_valid),
      .i_corr          (record),
      .i_tag           (record_tag),
      .o_ready         (record_ready),
      .i_open          (opening && i_ctx.fec),
      .i_rollback      (frame_end && !commit && frame_fec),
      .i_rollback_frame(frame_no),
      .o_head          (store_head),
      .o_level         (store_level),
      .i_free          (store_free)
  );

  // EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt   <= '0;
      o_sym1g <= '0;
    end else begin
      o_evt[EV_FEC1G_CW_CORR] <= record_valid && record.verdict == US1G_CW_CORR;
      o_evt[EV_FEC1G_CW_FAIL] <= record_valid && record.verdict == US1G_CW_FAIL;
      o_evt[EV_US1G_BUF_DROP] <= buffer_drop;
      o_sym1g <= record_valid && record.verdict == US1G_CW_CORR ? record.count : '0;
    end
  end

  // READOUT

  // One word a cycle from the head frame. A block boundary falls inside a
  // word after every odd block, so slot 1 may start the next record.
  logic [COUNT_W-1:0] position_r;  // frame byte in slot 0, always even
  logic [US1G_LEN_W-1:0] offset_r;  // its offset in its block
  logic [PAIR_W-1:0] pair_r;  // next pair of the head record
  logic failed_r;  // a finished block of the frame failed

  logic decode;
  logic slot1;
  logic word_last;
  logic slot1_next;
  logic [US1G_LEN_W-1:0] offset1;
  logic end0;
  logic end1;
  logic records_in;
  logic match0;
  logic match1;
  logic [PAIR_W-1:0] pair1;
  logic [7:0] fix0;
  logic [7:0] fix1;
  logic failed_word;
  logic [PAIR_W-1:0] pair_nxt;

  function automatic logic pair_matches(
      input logic [3:0] count, input logic [US1G_RS_T-1:0][US1G_LEN_W-1:0] position,
      input logic [PAIR_W-1:0] pair, input logic [US1G_LEN_W-1:0] offset);
    return 32'(pair) < 32'(count) && position[pair[2:0]] == offset;
  endfunction

  always_comb begin
    decode = head.decode;
    slot1 = position_r + 1'b1 < head.length;
    word_last = position_r + COUNT_W'(2) >= head.length;
    slot1_next = slot1 && offset_r == BLOCK_LAST;
    offset1 = slot1_next ? '0 : offset_r + 1'b1;
    end0 = offset_r == BLOCK_LAST || !slot1;
    end1 = slot1 && (offset1 == BLOCK_LAST || word_last);

    records_in = !decode || 32'(store_level) >= 1 + 32'(slot1_next);
    ram_read = i_rst_n && queue_valid && records_in;

    // Corrections of the two bytes
    match0 = decode && pair_matches(store_head[0].count, store_head[0].position, pair_r, offset_r);
    pair1 = pair_r + PAIR_W'(match0);
    if (slot1_next)
      match1 = decode && pair_matches(store_head[1].count, store_head[1].position, '0, '0);
    else
      match1 = decode && slot1 && pair_matches(
        store_head[0].count, store_head[0].position, pair1, offset1
      );
    fix0 = match0 ? store_head[0].value[pair_r[2:0]] : 8'h00;
    fix1 = !match1 ? 8'h00 : slot1_next ? store_head[1].value[0] : store_head[0].value[pair1[2:0]];

    failed_word = decode && (store_head[0].verdict == US1G_CW_FAIL
        || (slot1_next && store_head[1].verdict == US1G_CW_FAIL));

    // Records freed, and the pair pointer of the next head
    store_free = '0;
    if (ram_read && decode) store_free = 2'(end0) + 2'(end1);
    if (end0 && !slot1) pair_nxt = '0;
    else if (end1) pair_nxt = '0;
    else if (slot1_next) pair_nxt = PAIR_W'(match1);
    else pair_nxt = pair1 + PAIR_W'(match1);

    queue_pop = ram_read && word_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r <= '0;
      position_r <= '0;
      offset_r <= '0;
      pair_r <= '0;
      failed_r <= 1'b0;
    end else if (ram_read) begin
      read_ptr_r <= read_ptr_r + 1'b1;
      if (word_last) begin
        position_r <= '0;
        offset_r <= '0;
        pair_r <= '0;
        failed_r <= 1'b0;
      end else begin
        position_r <= position_r + COUNT_W'(2);
        offset_r <= end1 ? '0 : offset1 + 1'b1;
        pair_r <= pair_nxt;
        failed_r <= failed_r || failed_word;
      end
    end
  end

  // OUTPUT STAGES
  // The RAM answers in the next cycle, and the corrected bytes leave one
  // cycle after that.
  logic [1:0] read_valid_r;
  logic read_first_r;
  logic [1:0] read_last_r;
  logic read_bad_r;
  logic [1:0][7:0] read_fix_r;
  us1g_ctx_t read_ctx_r;

  logic [1:0] out_valid_r;
  us1g_fec_byte_t [1:0] out_byte_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
      out_valid_r  <= '0;
    end else begin
      read_valid_r <= ram_read ? {slot1, 1'b1} : 2'b00;
      out_valid_r  <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_first_r <= position_r == '0;
    read_last_r  <= {word_last && slot1, word_last && !slot1};
    read_bad_r   <= failed_r || failed_word;
    read_fix_r   <= {fix1, fix0};
    read_ctx_r   <= head.ctx;

    for (int s = 0; s < 2; s++) begin
      out_byte_r[s].valid <= 1'b0;
      out_byte_r[s].data  <= ram_read_data[8*s+:8] ^ read_fix_r[s];
      out_byte_r[s].first <= s == 0 && read_first_r;
      out_byte_r[s].last  <= read_last_r[s];
      out_byte_r[s].bad   <= read_last_r[s] && read_bad_r;
    end
    o_ctx <= read_ctx_r;
  end

  always_comb begin
    o_byte = out_byte_r;
    for (int s = 0; s < 2; s++) o_byte[s].valid = out_valid_r[s];
  end

  // ASSERTIONS
  // Checks on the inputs take i_rst_n as sampled, because the reset drops
  // in the cycle after the last one whose inputs it masks.
`ifndef SYNTHESIS
  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r - read_ptr_r <= PTR_W'(BUF_WORDS))
  else $error("bat_us1g_fec: %0d words held, the buffer has %0d", write_r - read_ptr_r, BUF_WORDS);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r |-> queue_ready)
  else $error("bat_us1g_fec: frame committed to a full queue");

  a_frame_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_read && position_r == '0 |-> read_ptr_r == head.start)
  else $error("bat_us1g_fec: frame read from word %0d, stored from %0d", read_ptr_r, head.start);

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !(word_write && tail_r))
  else $error("bat_us1g_fec: two buffer writes in one cycle");

  a_first_in_slot0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !(i_byte[1].valid && i_byte[1].first))
  else $error("bat_us1g_fec: first byte in slot 1");

  a_packed_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_byte[1].valid |-> i_byte[0].valid)
  else $error("bat_us1g_fec: slot 1 without slot 0");

  a_codeword_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(codeword_level) < US1G_CW_QUEUE)
  else $error("bat_us1g_fec: codeword queue at %0d", codeword_level);

  a_length_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && commit |-> count_nxt != '0)
  else $error("bat_us1g_fec: frame without a byte committed");
`endif

endmodule
