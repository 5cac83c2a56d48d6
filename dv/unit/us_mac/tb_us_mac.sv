module tb_us_mac;
  import bat_pkg::*;
  import bat_us1g_pkg::*;

  typedef enum int {
    F_CLIENT,
    F_REPORT,
    F_REG_REQ,
    F_REG_ACK,
    F_MPCP_OTHER
  } fkind_e;

  typedef enum int {
    E_NONE,
    E_CRC8,
    E_LLID,
    E_FCS,
    E_CODE,  // invalid sync header inside the frame
    E_BAD,  // decoder mark on one block
    E_BAD_FCS,
    E_CRC8_FCS,
    E_CUT,  // burst ends inside the frame
    E_RUNT,
    E_GIANT
  } ferr_e;

  typedef struct {
    logic [AXIS_W-1:0] data[$];
    logic [AXIS_KEEP_W-1:0] keep[$];
    int link;
    bit err;
    longint first_cycle;
    longint end_cycle;
    bit from1g;
  } got_frame_t;

  // The 1G path is stood in for by this bench: its frames start with a
  // marker in DA, which a 10G frame carries with chance 2^-32
  localparam logic [31:0] MARK_1G = 32'h4731_4731;

  typedef struct {
    int    lo;
    int    hi;
    mib_e  cnt;
    llid_t link;
    int    inc;
  } exp_lane_t;

  typedef struct {
    byte unsigned data[$];
    int link;
    bit err;
  } exp_frame_t;

  typedef struct packed {
    logic [1:0]  sh;
    logic [63:0] payload;
    logic        bad;
  } line_blk_t;

  // STATE
  longint unsigned rng_state;
  int errors;
  exp_frame_t exp_frames[$];
  mpcp_msg_t exp_msgs[$];
  int exp_events[EV_N];
  fec_slot_t feed[$];
  burst_tag_t feed_tag[$];
  int feed_drops[$];  // coding drops that each queued block ends
  bit feed_dense[$];  // two blocks every cycle, no idle cycle inside the burst
  bit feed_lead1[$];  // the burst's first block goes alone in slot 1
  int exp_code[longint];  // coding drops of the blocks driven in each cycle
  burst_tag_t exp_code_tag[longint];
  int ready_permille;
  int msg_ready_permille;
  bit tail_idle;  // idle blocks after the last frame of a burst

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'(rand64() % longint'(hi - lo + 1));
  endfunction

  // CODES
  function automatic logic [31:0] crc32(byte unsigned bytes[$]);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    foreach (bytes[n]) begin
      c = c ^ 32'(bytes[n]);
      for (int i = 0; i < 8; i++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
    end
    return ~c;
  endfunction

  function automatic byte unsigned crc8(byte unsigned bytes[$]);
    logic [7:0] c;
    logic fb;
    c = 0;
    foreach (bytes[n]) begin
      for (int i = 0; i < 8; i++) begin
        fb = c[7] ^ bytes[n][i];
        c  = {c[6:0], 1'b0} ^ (fb ? 8'h07 : 8'h00);
      end
    end
    return c;
  endfunction

  function automatic logic [63:0] scramble(ref logic [57:0] state, input logic [63:0] plain);
    logic [63:0] out;
    for (int i = 0; i < 64; i++) begin
      out[i] = plain[i] ^ state[38] ^ state[57];
      state  = {state[56:0], out[i]};
    end
    return out;
  endfunction

  // FRAMES
  function automatic void put16(ref byte unsigned b[$], input logic [15:0] v);
    b.push_back(v[15:8]);
    b.push_back(v[7:0]);
  endfunction

  function automatic void put32(ref byte unsigned b[$], input logic [31:0] v);
    put16(b, v[31:16]);
    put16(b, v[15:0]);
  endfunction

  // Client bytes of a frame, DA to the end of the pad
  function automatic void frame_body(fkind_e kind, int len, tq_t timestamp, ref mpcp_msg_t msg,
                                     ref byte unsigned b[$]);
    logic [47:0] sa;
    sa = {16'h02AA, 32'(rand64())};
    b.delete();
    msg = '0;
    msg.mac = sa;
    if (kind == F_CLIENT) begin
      for (int i = 0; i < 12; i++) b.push_back(8'(rand64()));
      put16(b, 16'h0800);
      while (b.size() < len - 4) b.push_back(8'(rand64()));
      return;
    end
    for (int i = 0; i < 6; i++) b.push_back(MPCP_DA[47-8*i-:8]);
    for (int i = 0; i < 6; i++) b.push_back(sa[47-8*i-:8]);
    put16(b, ETHERTYPE_MPCP);
    case (kind)
      F_REPORT: begin
        put16(b, OPC_REPORT);
        put32(b, timestamp);
        b.push_back(8'h01);
        b.push_back(8'h01);
        msg.kind   = MSG_REPORT;
        msg.report = 32'(rand64());
        put32(b, msg.report);
      end
      F_REG_REQ: begin
        put16(b, OPC_REG_REQ);
        put32(b, timestamp);
        msg.kind = MSG_REG_REQ;
        msg.flags = REQ_FLAG_REGISTER;
        msg.pending = 8'(rand_range(0, 4));
        b.push_back(msg.flags);
        b.push_back(msg.pending);
      end
      F_REG_ACK: begin
        put16(b, OPC_REG_ACK);
        put32(b, timestamp);
        msg.kind  = MSG_REG_ACK;
        msg.flags = ACK_FLAG_ACK;
        msg.port  = 16'(rand_range(0, 255));
        b.push_back(msg.flags);
        put16(b, msg.port);
        put16(b, 16'd50);
      end
      default: begin
        put16(b, OPC_GATE);
        put32(b, timestamp);
      end
    endcase
    while (b.size() < FRAME_MIN - 4) b.push_back(8'h00);
  endfunction

  // BLOCK ENCODING
  function automatic line_blk_t ctrl_blk(logic [63:0] payload);
    return '{sh: SH_CTRL, payload: payload, bad: 1'b0};
  endfunction

  function automatic line_blk_t idle_blk();
    return ctrl_blk(64'h1E);
  endfunction

  // Blocks of one frame from its start block to its terminate block
  function automatic void encode(byte unsigned pre[8], byte unsigned b[$], bit at4,
                                 ref line_blk_t blks[$]);
    byte unsigned rest[$];
    logic [63:0] pl;
    int k;
    if (at4) begin
      pl = 64'h33;
      for (int i = 1; i < 4; i++) pl[8*(4+i)+:8] = pre[i];
      blks.push_back(ctrl_blk(pl));
      for (int i = 4; i < 8; i++) rest.push_back(pre[i]);
    end else begin
      pl = 64'h78;
      for (int i = 1; i < 8; i++) pl[8*i+:8] = pre[i];
      blks.push_back(ctrl_blk(pl));
    end
    foreach (b[i]) rest.push_back(b[i]);
    while (rest.size() >= 8) begin
      for (int i = 0; i < 8; i++) pl[8*i+:8] = rest.pop_front();
      blks.push_back('{sh: SH_DATA, payload: pl, bad: 1'b0});
    end
    k  = rest.size();
    pl = '0;
    case (k)
      0: pl[7:0] = 8'h87;
      1: pl[7:0] = 8'h99;
      2: pl[7:0] = 8'hAA;
      3: pl[7:0] = 8'hB4;
      4: pl[7:0] = 8'hCC;
      5: pl[7:0] = 8'hD2;
      6: pl[7:0] = 8'hE1;
      default: pl[7:0] = 8'hFF;
    endcase
    for (int i = 0; i < k; i++) pl[8*(i+1)+:8] = rest[i];
    blks.push_back(ctrl_blk(pl));
  endfunction

  function automatic void make_preamble(burst_tag_t tag, ferr_e fault, ref byte unsigned pre[8]);
    logic [15:0] llid;
    byte unsigned crc_in[$];
    llid = tag.disc ? LLID_BCAST : {8'h00, tag.llid};
    if (fault == E_LLID) llid = llid ^ 16'h0004;
    pre = '{8'hFB, 8'h55, 8'hD5, 8'h55, 8'h55, llid[15:8], llid[7:0], 8'h00};
    crc_in = '{pre[2], pre[3], pre[4], pre[5], pre[6]};
    pre[7] = crc8(crc_in);
    if (fault inside {E_CRC8, E_CRC8_FCS}) pre[7] = pre[7] ^ 8'h10;
  endfunction

  // One frame with its expected outcome
  function automatic void add_frame(burst_tag_t tag, fkind_e kind, int len, ferr_e fault,
                                    ref line_blk_t blks[$]);
    byte unsigned body[$];
    byte unsigned pre[8];
    logic [31:0] fcs;
    mpcp_msg_t msg;
    tq_t timestamp;
    int first;
    int pick;
    exp_frame_t e;

    timestamp = tag.bd_time.tq - tq_t'(rand_range(0, 12600));
    frame_body(kind, len, timestamp, msg, body);
    make_preamble(tag, fault, pre);
    fcs = crc32(body);
    if (fault inside {E_FCS, E_BAD_FCS, E_CRC8_FCS}) fcs = fcs ^ 32'h0100_0000;
    for (int i = 0; i < 4; i++) body.push_back(fcs[8*i+:8]);

    first = blks.size();
    encode(pre, body, rand_range(0, 1) == 1, blks);
    pick = rand_range(first + 1, blks.size() - 1);
    if (fault == E_CODE) blks[pick].sh = 2'b11;
    if (fault inside {E_BAD, E_BAD_FCS}) blks[pick].bad = 1'b1;

    // Expected outcome, checks in order
    case (fault)
      E_CODE, E_CUT, E_RUNT, E_GIANT: exp_events[EV_US_CODE_DROP]++;
      E_CRC8, E_CRC8_FCS: exp_events[EV_US_CRC8_DROP]++;
      E_LLID: exp_events[EV_US_LLID_DROP]++;
      E_FCS, E_BAD_FCS: exp_events[EV_US_FCS_DROP]++;
      default: begin
        if (kind == F_CLIENT) begin
          e.data = body;
          repeat (4) void'(e.data.pop_back());
          e.link = int'(tag.llid);
          e.err  = fault == E_BAD;
          exp_frames.push_back(e);
          exp_events[EV_US_FRAME]++;
          if (e.err) exp_events[EV_US_FEC_MARKED]++;
        end else if (kind == F_MPCP_OTHER || fault == E_BAD) begin
          exp_events[EV_US_MPCP_DROP]++;
        end else begin
          msg.llid = tag.llid;
          msg.disc = tag.disc;
          msg.rtt  = 16'(round_arrival(tag.bd_time) - timestamp);
          exp_msgs.push_back(msg);
        end
      end
    endcase
  endfunction

  // A burst of frames, scrambled from the tag's seed, queued for the input
  function automatic tq_t round_arrival(ltime_t t);
    int bits;
    bits = 33 * int'(t.fifth) + int'(t.lbit);
    return t.tq + tq_t'(bits >= 83 ? 1 : 0);
  endfunction

  // Coding drops that each block of a burst ends, from the block rules alone:
  // a start inside a frame, an invalid block inside a frame, a length out of
  // range at the terminate block, and a frame still open at the burst end
  function automatic void code_drops(line_blk_t blks[$], ref int drops[$]);
    bit open;
    int bytes;
    int d;
    int k;
    logic [7:0] kind;
    bit idle;
    open = 1'b0;
    bytes = 0;
    drops.delete();
    foreach (blks[i]) begin
      d = 0;
      kind = blks[i].payload[7:0];
      if (blks[i].sh == SH_DATA) begin
        bytes += 8;
      end else if (blks[i].sh != SH_CTRL) begin
        if (open) d++;
        open = 1'b0;
      end else if (kind == 8'h78 || kind == 8'h33) begin
        if (open) d++;
        open  = 1'b1;
        bytes = kind == 8'h33 ? -4 : 0;
      end else if (kind inside {8'h87, 8'h99, 8'hAA, 8'hB4, 8'hCC, 8'hD2, 8'hE1, 8'hFF}) begin
        case (kind)
          8'h87: k = 0;
          8'h99: k = 1;
          8'hAA: k = 2;
          8'hB4: k = 3;
          8'hCC: k = 4;
          8'hD2: k = 5;
          8'hE1: k = 6;
          default: k = 7;
        endcase
        if (open && (bytes + k < FRAME_MIN || bytes + k > FRAME_MAX)) d++;
        open = 1'b0;
      end else begin
        idle = kind == 8'h1E;
        for (int f = 0; f < 8; f++) idle &= blks[i].payload[8+7*f+:7] inside {7'h00, 7'h1E};
        if (!idle && open) d++;
        if (!idle) open = 1'b0;
      end
      if (i == blks.size() - 1 && open) d++;
      drops.push_back(d);
    end
  endfunction

  function automatic burst_tag_t new_tag(bit disc);
    burst_tag_t tag;
    tag.llid = 8'(rand_range(0, 255));
    tag.disc = disc;
    tag.bd_time = '{tq: 32'(rand64()), fifth: 3'(rand_range(0, 4)), lbit: 6'(rand_range(0, 32))};
    tag.seed = 58'(rand64());
    return tag;
  endfunction

  // Scrambled from the tag's seed and queued for the input
  function automatic void queue_burst(burst_tag_t tag, line_blk_t blks[$], bit dense = 1'b0,
                                      bit lead1 = 1'b0);
    logic [57:0] state;
    fec_slot_t s;
    int drops[$];
    code_drops(blks, drops);
    state = tag.seed;
    foreach (blks[i]) begin
      s.valid = 1'b1;
      s.blk = {scramble(state, blks[i].payload), blks[i].sh};
      s.bad = blks[i].bad;
      s.burst_start = i == 0;
      s.burst_end = i == blks.size() - 1;
      feed.push_back(s);
      feed_tag.push_back(tag);
      feed_drops.push_back(drops[i]);
      feed_dense.push_back(dense);
      feed_lead1.push_back(lead1);
    end
  endfunction

  function automatic void add_burst(int frames, int fault_permille, bit cut_last, bit client_only,
                                    bit mpcp_only = 1'b0);
    burst_tag_t tag;
    line_blk_t blks[$];
    fkind_e kind;
    ferr_e fault;
    int len;
    int r;

    tag = new_tag(rand_range(0, 9) == 0);

    repeat (rand_range(0, 3)) blks.push_back(idle_blk());
    for (int f = 0; f < frames; f++) begin
      r = rand_range(0, 99);
      kind = r < 70 ? F_CLIENT : r < 80 ? F_REPORT : r < 87 ? F_REG_REQ : r < 94 ? F_REG_ACK
          : F_MPCP_OTHER;
      if (client_only) kind = F_CLIENT;
      if (mpcp_only) kind = fkind_e'(rand_range(int'(F_REPORT), int'(F_REG_ACK)));
      len = kind == F_CLIENT ? (rand_range(0, 3) == 0 ? FRAME_MIN + rand_range(0, 20) :
                                rand_range(FRAME_MIN, FRAME_MAX)) : FRAME_MIN;
      fault = E_NONE;
      if (rand_range(0, 999) < fault_permille) fault = ferr_e'(rand_range(1, 10));
      if (fault == E_CUT) fault = E_NONE;
      if (fault == E_RUNT) len = rand_range(20, FRAME_MIN - 1);
      if (fault == E_GIANT) len = FRAME_MAX + rand_range(1, 40);
      if (kind != F_CLIENT && fault inside {E_RUNT, E_GIANT}) kind = F_CLIENT;
      if (cut_last && f == frames - 1) fault = E_CUT;
      add_frame(tag, kind, len, fault, blks);
      if (fault == E_CUT) begin
        repeat (rand_range(1, 3)) void'(blks.pop_back());
      end else if (tail_idle || f != frames - 1) begin
        repeat (rand_range(0, 2)) blks.push_back(idle_blk());
      end
    end
    queue_burst(tag, blks);
  endfunction

  // CODING FAULT RUNS
  function automatic line_blk_t start_blk(burst_tag_t tag, bit at4);
    byte unsigned pre[8];
    logic [63:0] pl;
    make_preamble(tag, E_NONE, pre);
    if (at4) begin
      pl = 64'h33;
      for (int i = 1; i < 4; i++) pl[8*(4+i)+:8] = pre[i];
    end else begin
      pl = 64'h78;
      for (int i = 1; i < 8; i++) pl[8*i+:8] = pre[i];
    end
    return ctrl_blk(pl);
  endfunction

  // A bad sync header, or an all-control block with a code other than idle or error
  function automatic line_blk_t invalid_blk();
    line_blk_t b;
    b = '{sh: rand_range(0, 1) == 1 ? 2'b11 : 2'b00, payload: rand64(), bad: 1'b0};
    if (rand_range(0, 2) == 0) begin
      b = idle_blk();
      b.payload[8+7*rand_range(0, 7)+:7] = 7'h2D;
    end
    return b;
  endfunction

  // A terminate block with k random bytes, so the frame before it can be
  // short of 64 bytes or of its whole preamble
  function automatic line_blk_t term_blk(int k);
    logic [7:0] kinds[8] = '{8'h87, 8'h99, 8'hAA, 8'hB4, 8'hCC, 8'hD2, 8'hE1, 8'hFF};
    logic [63:0] pl;
    pl = '0;
    pl[7:0] = kinds[k];
    for (int i = 0; i < k; i++) pl[8*(i+1)+:8] = 8'(rand64());
    return ctrl_blk(pl);
  endfunction

  function automatic int short_len();
    return rand_range(FRAME_MIN, 200);
  endfunction

  function automatic void add_cut_frame(burst_tag_t tag, ref line_blk_t blks[$]);
    add_frame(tag, F_CLIENT, short_len(), E_CUT, blks);
    repeat (rand_range(1, 3)) void'(blks.pop_back());
  endfunction

  typedef enum int {
    END_GOOD,  // a whole frame, then idle or nothing
    END_CUT,  // inside a frame
    END_STARTS,  // inside a run of starts
    END_TRIPLE,  // a frame left open, then two starts in the last cycle
    END_SHORT  // a frame left open, then a start and a terminate block in the last cycle
  } code_end_e;

  // Good frames with runs of coding faults between them. For a dense burst
  // the last block goes in slot last_slot, moved there by an idle block at
  // the front.
  function automatic void add_code_burst(bit disc, bit dense, bit lead1, code_end_e ending,
                                         int last_slot);
    burst_tag_t tag;
    line_blk_t blks[$];
    int n;
    tag = new_tag(disc);
    add_frame(tag, F_CLIENT, short_len(), E_NONE, blks);

    repeat (rand_range(1, 4)) begin
      case (rand_range(0, 3))
        0: begin
          n = rand_range(2, 7);
          repeat (n) blks.push_back(start_blk(tag, rand_range(0, 1) == 1));
          exp_events[EV_US_CODE_DROP] += n;
        end
        1: begin
          n = rand_range(1, 4);
          repeat (n) begin
            blks.push_back(start_blk(tag, rand_range(0, 1) == 1));
            repeat (rand_range(1, 3)) blks.push_back(invalid_blk());
          end
          exp_events[EV_US_CODE_DROP] += n;
        end
        2: begin
          n = rand_range(1, 3);
          repeat (n) begin
            blks.push_back(start_blk(tag, rand_range(0, 1) == 1));
            repeat (rand_range(0, 2)) blks.push_back('{sh: SH_DATA, payload: rand64(), bad: 1'b0});
            blks.push_back(term_blk(rand_range(0, 7)));
          end
          exp_events[EV_US_CODE_DROP] += n;
        end
        default: add_cut_frame(tag, blks);
      endcase
      if (rand_range(0, 1) == 1) add_frame(tag, F_CLIENT, short_len(), E_NONE, blks);
    end

    case (ending)
      END_GOOD: begin
        add_frame(tag, F_CLIENT, short_len(), E_NONE, blks);
        repeat (rand_range(0, 2)) blks.push_back(idle_blk());
      end
      END_CUT: add_cut_frame(tag, blks);
      END_STARTS: begin
        n = rand_range(1, 5);
        repeat (n) blks.push_back(start_blk(tag, rand_range(0, 1) == 1));
        exp_events[EV_US_CODE_DROP] += n;
      end
      END_TRIPLE: begin
        add_cut_frame(tag, blks);
        repeat (2) blks.push_back(start_blk(tag, rand_range(0, 1) == 1));
        exp_events[EV_US_CODE_DROP] += 2;
      end
      default: begin
        add_cut_frame(tag, blks);
        blks.push_back(start_blk(tag, rand_range(0, 1) == 1));
        blks.push_back(term_blk(rand_range(0, 7)));
        exp_events[EV_US_CODE_DROP]++;
      end
    endcase

    if (dense && (blks.size() - 1 + int'(lead1)) % 2 != last_slot) blks.push_front(idle_blk());
    queue_burst(tag, blks, dense, lead1);
  endfunction

  // A burst of one start block, cut at once
  function automatic void add_lone_start(bit disc, bit lead1);
    burst_tag_t lone;
    line_blk_t blks[$];
    lone = new_tag(disc);
    blks.push_back(start_blk(lone, rand_range(0, 1) == 1));
    exp_events[EV_US_CODE_DROP]++;
    queue_burst(lone, blks, 1'b1, lead1);
  endfunction

  // DUT
  logic clk;
  logic rst_n;
  logic sweep_busy;
  fec_slot_t [SLOTS-1:0] slot;
  burst_tag_t tag;
  logic [AXIS_W-1:0] tdata;
  logic [AXIS_KEEP_W-1:0] tkeep;
  logic tlast;
  logic [AXIS_USER_W-1:0] tuser;
  logic tvalid;
  logic tready;
  logic msg_valid;
  mpcp_msg_t msg;
  logic msg_ready;
  logic rpt_valid;
  report_wr_t rpt;
  logic rpt_ready;
  evt_vec_t evt;
  evt1g_vec_t evt1g;
  logic [1:0] code_count;
  link_evt_t [US_LANES-1:0] link_evt;
  us1g_beat_t beat1g;
  logic beat1g_valid;
  logic beat1g_ready;
  logic frame1g;
  logic msg1g_valid;
  mpcp_msg_t msg1g;
  us1g_out_t out1g;
  us1g_drop_t code1g;

  bat_us_mac u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_sweep_busy(sweep_busy),
      .i_slot      (slot),
      .i_tag       (tag),
      .o_tdata     (tdata),
      .o_tkeep     (tkeep),
      .o_tlast     (tlast),
      .o_tuser     (tuser),
      .o_tvalid    (tvalid),
      .i_tready    (tready),
      .o_msg_valid (msg_valid),
      .o_msg       (msg),
      .i_msg_ready (msg_ready),
      .o_rpt_valid (rpt_valid),
      .o_rpt       (rpt),
      .i_rpt_ready (rpt_ready),
      .i_us1g_beat      (beat1g),
      .i_us1g_beat_valid(beat1g_valid),
      .o_us1g_beat_ready(beat1g_ready),
      .i_us1g_frame     (frame1g),
      .i_msg1g_valid    (msg1g_valid),
      .i_msg1g          (msg1g),
      .i_out1g          (out1g),
      .i_code1g         (code1g),
      .o_evt       (evt),
      .o_evt1g     (evt1g),
      .o_code_count(code_count),
      .o_link_evt  (link_evt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;

  // 1G SOURCE
  // Committed frames of bat_us1g_mac's FIFO, offered beat by beat. The frame
  // flag stays high up to the cycle in which the last beat is taken.
  exp_frame_t q1g[$];
  exp_frame_t exp1g[$];
  int beat1g_index;
  int seq1g;

  function automatic void beat_of(exp_frame_t f, int index, ref us1g_beat_t b);
    int n;
    n = f.data.size() - 16 * index;
    b = '0;
    for (int i = 0; i < AXIS_KEEP_W && i < n; i++) begin
      b.data[8*i+:8] = f.data[16*index+i];
      b.keep[i] = 1'b1;
    end
    b.last = n <= AXIS_KEEP_W;
    b.link = llid_t'(f.link);
    b.err = b.last && f.err;
  endfunction

  function automatic void queue_1g(int len);
    exp_frame_t f;
    f.data.delete();
    for (int i = 0; i < 4; i++) f.data.push_back(MARK_1G[8*i+:8]);
    f.data.push_back(8'(seq1g >> 8));
    f.data.push_back(8'(seq1g));
    seq1g++;
    while (f.data.size() < len) f.data.push_back(8'(rand64()));
    f.link = rand_range(0, 255);
    f.err  = rand_range(0, 3) == 0;
    q1g.push_back(f);
    exp1g.push_back(f);
  endfunction

  always @(posedge clk) begin
    us1g_beat_t b;
    if (!rst_n) begin
      q1g.delete();
      beat1g_index = 0;
    end else if (beat1g_valid && beat1g_ready) begin
      if (beat1g.last) begin
        void'(q1g.pop_front());
        beat1g_index = 0;
      end else begin
        beat1g_index++;
      end
    end
    frame1g <= q1g.size() > 0;
    beat1g_valid <= q1g.size() > 0;
    if (q1g.size() > 0) beat_of(q1g[0], beat1g_index, b);
    else b = us1g_beat_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    beat1g <= b;
  end

  // 1G MESSAGES
  mpcp_msg_t exp_msgs1g[$];
  longint msg1g_pushed[$];  // cycle of each push not yet offered
  int msg1g_index;
  int msgs1g_taken;
  int msgs1g_refused;
  int msgs10g_seen;

  function automatic void check_msg1g();
    if (msg1g_index >= exp_msgs1g.size()) begin
      $error("unexpected 1G MPCP message %p", msg);
      errors++;
      return;
    end
    if (msg != exp_msgs1g[msg1g_index]) begin
      $error("1G MPCP message %0d: %p, expected %p", msg1g_index, msg, exp_msgs1g[msg1g_index]);
      errors++;
    end
    if (rpt_valid != (msg.kind == MSG_REPORT) || (rpt_valid && (rpt.llid != msg.llid || rpt.bytes != msg.report)))
    begin
      $error("report write does not follow 1G message %0d", msg1g_index);
      errors++;
    end
    msg1g_index++;
    void'(msg1g_pushed.pop_front());
    if (msg_ready && (!rpt_valid || rpt_ready)) begin
      msgs1g_taken++;
      if (!msg.disc) expect_lane(msg.kind == MSG_REPORT ? MIB_MPCP_REPORT : msg.kind == MSG_REG_REQ ?
                                 MIB_MPCP_REG_REQ : MIB_MPCP_REG_ACK, msg.llid, 16);
    end else begin
      msgs1g_refused++;
      if (!msg.disc) expect_lane(MIB_MPCP_DROP, msg.llid, 16);
    end
  endfunction

  // A waiting 1G message leaves in the first cycle with no 10G message
  int waits_for_10g;

  // The push is taken as the cycle in which the unit samples it, read here at
  // the clock edge, because the task that drives it runs in an order against
  // this block that differs between simulators.
  always @(posedge clk) begin
    if (rst_n) begin
      if (msg1g_valid) msg1g_pushed.push_back(cycle);
      if (msg_valid && !msg.rate_1g) msgs10g_seen++;
      if (msg1g_pushed.size() > 0 && msg1g_pushed[0] + 1 <= cycle && msg_valid && !msg.rate_1g) waits_for_10g++;
      if (msg1g_pushed.size() > 0 && msg1g_pushed[0] + 1 <= cycle && !msg_valid) begin
        $error("1G message pushed in cycle %0d still waits in cycle %0d with no message offered",
               msg1g_pushed[0], cycle);
        errors++;
      end
    end
  end

  // LANE 3 AND 1G PORT EVENTS
  exp_lane_t exp_lane[$];

  function automatic void expect_lane(mib_e cnt, llid_t link, int wait_max);
    exp_lane.push_back('{lo: int'(cycle) + 1, hi: int'(cycle) + 2 + wait_max, cnt: cnt, link: link, inc: 1});
  endfunction
  int got_events1g[EV1G_N];
  int exp_events1g[EV1G_N];
  longint lane_last;
  int lane_events;
  int lane_code_drops;

  always @(posedge clk) begin
    int k;
    if (rst_n) begin
      for (int i = 0; i < EV1G_N; i++) if (evt1g[i]) got_events1g[i]++;
      if (link_evt[US_LANE_1G].valid) begin
        lane_events++;
        if (cycle - lane_last < 8) begin
          $error("lane 3 events in cycles %0d and %0d", lane_last, cycle);
          errors++;
        end
        lane_last = cycle;
        k = -1;
        foreach (exp_lane[i]) begin
          if (k < 0 && exp_lane[i].lo <= cycle && cycle <= exp_lane[i].hi && exp_lane[i].cnt == link_evt[US_LANE_1G].cnt
              && exp_lane[i].link == link_evt[US_LANE_1G].link)
            k = i;
        end
        if (k < 0) begin
          $error("lane 3 event %s link %0d inc %0d matches no expected event", link_evt[US_LANE_1G].cnt.name(),
                 link_evt[US_LANE_1G].link, link_evt[US_LANE_1G].inc);
          errors++;
        end else if (exp_lane[k].cnt == MIB_US_CODE_DROP) begin
          lane_code_drops += int'(link_evt[US_LANE_1G].inc);
          exp_lane[k].inc -= int'(link_evt[US_LANE_1G].inc);
          if (exp_lane[k].inc < 0) begin
            $error("lane 3 counts more coding drops of link %0d than were made", exp_lane[k].link);
            errors++;
          end
          if (exp_lane[k].inc <= 0) exp_lane.delete(k);
        end else begin
          if (link_evt[US_LANE_1G].inc != 3'd1) begin
            $error("lane 3 outcome with inc %0d", link_evt[US_LANE_1G].inc);
            errors++;
          end
          exp_lane.delete(k);
        end
      end
      foreach (exp_lane[i]) begin
        if (exp_lane[i].hi < cycle) begin
          $error("lane 3 event %s link %0d expected by cycle %0d did not come", exp_lane[i].cnt.name(),
                 exp_lane[i].link, exp_lane[i].hi);
          errors++;
          exp_lane[i].hi = 1 << 30;
        end
      end
    end
  end

  // One 1G outcome, driven for one cycle, with its counts from the reason table
  task automatic drive_out1g(us1g_reason_e reason, int link, bit disc, bit marked);
    us1g_out_t o;
    o = '{valid: 1'b1, reason: reason, llid: llid_t'(link), disc: disc, marked: marked};
    out1g <= o;
    case (reason)
      OUT1G_CRC8: exp_events1g[EV_US_CRC8_DROP-EV1G_BASE]++;
      OUT1G_LLID: exp_events1g[EV_US_LLID_DROP-EV1G_BASE]++;
      OUT1G_FCS: exp_events1g[EV_US_FCS_DROP-EV1G_BASE]++;
      OUT1G_MPCP_DROP: exp_events1g[EV_US_MPCP_DROP-EV1G_BASE]++;
      OUT1G_OVERFLOW: exp_events1g[EV_US_OVERFLOW_DROP-EV1G_BASE]++;
      default: ;
    endcase
    if (!disc && !(reason inside {OUT1G_CLIENT, OUT1G_MPCP})) begin
      exp_lane_t e;
      e.lo = int'(cycle) + 2;
      e.hi = int'(cycle) + 2 + 8;
      e.link = llid_t'(link);
      e.inc = 1;
      case (reason)
        OUT1G_CRC8: e.cnt = MIB_US_CRC8_DROP;
        OUT1G_LLID: e.cnt = MIB_US_LLID_DROP;
        OUT1G_FCS: e.cnt = MIB_US_FCS_DROP;
        OUT1G_MPCP_DROP: e.cnt = marked ? MIB_US_FEC_MARKED : MIB_MPCP_DROP;
        default: e.cnt = MIB_US_OVERFLOW_DROP;
      endcase
      exp_lane.push_back(e);
    end
    @(posedge clk);
    out1g <= '0;
  endtask

  task automatic drive_code1g(int link, bit disc);
    code1g <= '{valid: 1'b1, llid: llid_t'(link), disc: disc};
    exp_events1g[EV_US_CODE_DROP-EV1G_BASE]++;
    if (!disc) begin
      if (exp_lane.size() > 0 && exp_lane[$].cnt == MIB_US_CODE_DROP && exp_lane[$].link == llid_t'(link)) begin
        exp_lane[$].inc++;
        exp_lane[$].hi = int'(cycle) + 2 + 16;
      end else begin
        exp_lane.push_back('{lo: int'(cycle) + 2, hi: int'(cycle) + 2 + 16, cnt: MIB_US_CODE_DROP,
                             link: llid_t'(link), inc: 1});
      end
    end
    @(posedge clk);
    code1g <= '0;
  endtask

  mpcp_msg_t msg1g_q[$];  // 1G messages to drive

  task automatic push_msg1g(mpcp_kind_e kind, bit disc);
    mpcp_msg_t m;
    m = '0;
    m.kind = kind;
    m.llid = llid_t'(rand_range(0, 255));
    m.disc = disc;
    m.mac = {16'h02AA, 32'(rand64())};
    m.rtt = 16'(rand64());
    m.report = kind == MSG_REPORT ? 32'(rand64()) : '0;
    m.flags = kind == MSG_REPORT ? 8'h00 : 8'h02;
    m.rate_1g = 1'b1;
    msg1g_q.push_back(m);
    exp_msgs1g.push_back(m);
    @(posedge clk);
  endtask

  // The pulses are driven from a clocked block, so that the unit samples
  // them in the same cycle on every simulator
  always @(posedge clk) begin
    if (!rst_n) begin
      msg1g_valid <= 1'b0;
      msg1g_q.delete();
    end else if (msg1g_q.size() > 0) begin
      msg1g <= msg1g_q.pop_front();
      msg1g_valid <= 1'b1;
    end else begin
      msg1g_valid <= 1'b0;
    end
  end

  // DRIVER
  // Zero to two blocks a cycle, a new burst only in slot 0 or behind an empty slot 0
  longint last_in_cycle;
  int gap;

  function automatic fec_slot_t take_block(ref int drops);
    void'(feed_tag.pop_front());
    void'(feed_dense.pop_front());
    void'(feed_lead1.pop_front());
    drops += feed_drops.pop_front();
    return feed.pop_front();
  endfunction

  always @(posedge clk) begin
    int pattern;
    int drops;
    bit dense;
    bit alone1;
    burst_tag_t burst;
    fec_slot_t first;
    fec_slot_t second;
    if (!rst_n) begin
      cycle     <= 0;
      slot      <= '0;
      tag       <= '0;
      gap       <= 0;
      tready    <= 1'b1;
      msg_ready <= 1'b1;
      rpt_ready <= 1'b1;
    end else begin
      cycle <= cycle + 1;
      slot  <= '0;
      pattern = rand_range(0, 99);
      if (gap != 0) begin
        gap <= gap - 1;
      end else if (feed.size() != 0 && (feed_dense[0] || pattern >= 10)) begin
        dense  = feed_dense[0];
        alone1 = dense ? feed_lead1[0] && feed[0].burst_start : pattern < 20;
        burst  = feed_tag[0];
        tag <= burst;
        drops  = 0;
        first  = take_block(drops);
        second = '0;
        if (alone1) begin
          slot[1] <= first;
        end else begin
          if (!first.burst_end && (dense || pattern >= 35) && feed.size() != 0 && !feed[0].burst_start)
          begin
            second = take_block(drops);
          end
          slot[0] <= first;
          slot[1] <= second;
        end
        if (first.burst_end || (second.valid && second.burst_end)) gap <= rand_range(2, 30);
        if (drops != 0) begin
          exp_code[cycle] = drops;
          exp_code_tag[cycle] = burst;
        end
        last_in_cycle <= cycle;
      end
      tready    <= rand_range(0, 999) < ready_permille;
      msg_ready <= rand_range(0, 999) < msg_ready_permille;
      rpt_ready <= rand_range(0, 999) < msg_ready_permille;
    end
  end

  // MONITOR
  got_frame_t got[$];
  got_frame_t fresh;
  bit got_open;
  int got_events[EV_N];
  int msgs_taken;
  int msgs_refused;
  int msg_index;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < EV_N; i++) if (evt[i]) got_events[i]++;
      got_events[EV_US_CODE_DROP] += int'(code_count);
      if (evt[EV_US_CODE_DROP]) begin
        $error("EV_US_CODE_DROP pulsed in cycle %0d", cycle);
        errors++;
      end
      if (tvalid && sweep_busy) begin
        $error("client beat during the sweep");
        errors++;
      end
      if (tvalid && tready) begin
        if (!got_open) begin
          fresh.link = int'(tuser[7:0]);
          fresh.first_cycle = cycle;
          fresh.from1g = tdata[31:0] == MARK_1G;
          got.push_back(fresh);
          got_open = 1'b1;
        end
        got[$].data.push_back(tdata);
        got[$].keep.push_back(tkeep);
        if (int'(tuser[7:0]) != got[$].link || tuser[8] || (tuser[9] && !tlast)) begin
          $error("TUSER %h inside a frame of link %0d", tuser, got[$].link);
          errors++;
        end
        if (tlast) begin
          got[$].err = tuser[9];
          got[$].end_cycle = cycle;
          got_open = 1'b0;
        end
      end
      if (msg_valid && msg.rate_1g) begin
        check_msg1g();
      end else if (msg_valid) begin
        if (msg_index >= exp_msgs.size()) begin
          $error("unexpected MPCP message %p", msg);
          errors++;
        end else if (msg != exp_msgs[msg_index]) begin
          $error("MPCP message %0d: %p, expected %p", msg_index, msg, exp_msgs[msg_index]);
          errors++;
        end
        if (rpt_valid != (msg.kind == MSG_REPORT) || (rpt_valid && (rpt.llid != msg.llid
            || rpt.bytes != msg.report))) begin
          $error("report write does not follow message %0d", msg_index);
          errors++;
        end
        msg_index++;
        if (msg_ready && (!rpt_valid || rpt_ready)) msgs_taken++;
        else msgs_refused++;
      end
    end
  end

  // CODING DROPS
  // The unit notes give no latency from i_slot to the receive stage, so the
  // first drop sets it and every later cycle is held to it.
  int code_latency;
  int code_cycles[4];  // cycles with 1 to 3 drops in unicast windows
  int code_cycles_disc[4];  // and in discovery windows

  always @(posedge clk) begin
    longint k;
    int want;
    link_evt_t lane;
    lane = link_evt[US_LANE_CODE];
    if (!rst_n) begin
      exp_code.delete();
      exp_code_tag.delete();
    end else begin
      if (code_latency < 0 && code_count != 2'd0) begin
        if (exp_code.first(k)) begin
          code_latency = int'(cycle - k);
          $display("tb_us_mac: coding drops leave %0d cycles after their blocks are driven", code_latency);
          if (code_latency < 1 || code_latency > 16) begin
            $error("first coding drop %0d cycles after its blocks", code_latency);
            errors++;
          end
        end else begin
          $error("o_code_count %0d in cycle %0d with no coding drop sent", code_count, cycle);
          errors++;
        end
      end

      if (code_latency >= 0) begin
        k = cycle - longint'(code_latency);
        want = exp_code.exists(k) ? exp_code[k] : 0;
        if (int'(code_count) != want) begin
          $error("o_code_count %0d in cycle %0d, expected %0d", code_count, cycle, want);
          errors++;
        end
        if (want != 0 && exp_code_tag[k].disc) begin
          code_cycles_disc[want]++;
          if (lane.valid) begin
            $error("lane 0 event in cycle %0d for drops of a discovery window", cycle);
            errors++;
          end
        end else if (want != 0) begin
          code_cycles[want]++;
          if (!lane.valid || lane.link != exp_code_tag[k].llid || lane.cnt != MIB_US_CODE_DROP
              || int'(lane.inc) != want) begin
            $error("lane 0 in cycle %0d: valid %0b link %0d %s inc %0d, expected link %0d inc %0d",
                   cycle, lane.valid, lane.link, lane.cnt.name(), lane.inc, exp_code_tag[k].llid, want);
            errors++;
          end
        end else if (lane.valid) begin
          $error("lane 0 event in cycle %0d with no coding drop", cycle);
          errors++;
        end
        exp_code.delete(k);
        exp_code_tag.delete(k);
      end else if (lane.valid) begin
        $error("lane 0 event in cycle %0d before any coding drop", cycle);
        errors++;
      end

      // Independent of the model: lane 0 always carries the cycle's amount
      if (lane.valid && int'(lane.inc) != int'(code_count)) begin
        $error("lane 0 inc %0d with o_code_count %0d in cycle %0d", lane.inc, code_count, cycle);
        errors++;
      end
    end
  end

  function automatic void check_code_done();
    if (code_latency < 0 && exp_code.num() != 0) begin
      $error("%0d cycles of coding drops sent and none came out", exp_code.num());
      errors++;
    end
    foreach (exp_code[k]) begin
      if (code_latency >= 0 && k + longint'(code_latency) < cycle) begin
        $error("coding drops of cycle %0d never came out", k);
        errors++;
      end
    end
    $display("tb_us_mac: cycles with 1, 2 and 3 coding drops: %0d %0d %0d unicast, %0d %0d %0d discovery",
             code_cycles[1], code_cycles[2], code_cycles[3], code_cycles_disc[1], code_cycles_disc[2],
             code_cycles_disc[3]);
  endfunction

  // CHECKS
  function automatic bit frame_matches(got_frame_t g, exp_frame_t e);
    int n;
    int last;
    if (g.link != e.link || g.err != e.err) return 0;
    last = g.data.size() - 1;
    n = 0;
    foreach (g.data[b]) begin
      if (b != last && g.keep[b] != '1) return 0;
      if (b == last && (g.keep[b] == '0 || ((g.keep[b] + 1'b1) & g.keep[b]) != '0)) return 0;
      for (int i = 0; i < AXIS_KEEP_W; i++) begin
        if (g.keep[b][i]) begin
          if (n >= e.data.size() || g.data[b][8*i+:8] != e.data[n]) return 0;
          n++;
        end
      end
    end
    return n == e.data.size();
  endfunction

  task automatic run_until_drained();
    while (feed.size() != 0) @(posedge clk);
    repeat (400) @(posedge clk);
  endtask

  // Frames of both paths delivered after index first, in the source order
  // given, or with order empty in any order of the sources
  function automatic void check_merge(int first, string order, string name, bit may_drop = 1'b0);
    int k10;
    int k1g;
    int dropped;
    for (int i = first; i < got.size(); i++) begin
      if (order.len() > 0 && i - first < order.len() && got[i].from1g != (order[i-first] == "1")) begin
        $error("%s: frame %0d came from the %s path", name, i - first, got[i].from1g ? "1G" : "10G");
        errors++;
      end
      if (got[i].from1g) begin
        if (k1g >= exp1g.size() || !frame_matches(got[i], exp1g[k1g])) begin
          $error("%s: 1G frame %0d is not the next 1G frame", name, k1g);
          errors++;
        end
        k1g++;
      end else begin
        while (may_drop && k10 < exp_frames.size() && !frame_matches(got[i], exp_frames[k10])) begin
          k10++;
          dropped++;
        end
        if (k10 >= exp_frames.size() || !frame_matches(got[i], exp_frames[k10])) begin
          $error("%s: 10G frame %0d is not the next 10G frame", name, k10);
          errors++;
        end
        k10++;
      end
    end
    if (order.len() > 0 && got.size() - first != order.len()) begin
      $error("%s: %0d frames delivered, expected %0d", name, got.size() - first, order.len());
      errors++;
    end
    if (may_drop) k10 += exp_frames.size() - k10;
    if (k1g != exp1g.size() || k10 != exp_frames.size()) begin
      $error("%s: %0d of %0d 1G and %0d of %0d 10G frames delivered", name, k1g, exp1g.size(), k10,
             exp_frames.size());
      errors++;
    end
  endfunction

  task automatic run_second_source();
    int first;

    // Both output orders. The last frame so far came from the 10G path, so
    // with frames waiting in both FIFOs the 1G path goes first.
    ready_permille = 0;
    repeat (4) @(posedge clk);
    exp_frames.delete();
    first = got.size();
    // Two 10G frames of up to 125 beats each fit the 256-beat FIFO
    for (int i = 0; i < 3; i++) queue_1g(rand_range(FRAME_MIN - 4, 300));
    add_burst(2, 0, 1'b0, 1'b1);
    run_until_drained();
    ready_permille = 1000;
    repeat (400) @(posedge clk);
    check_merge(first, "1G1G1", "1G first");

    // It ended on a 1G frame, so now the 10G path goes first
    ready_permille = 0;
    repeat (4) @(posedge clk);
    exp_frames.delete();
    exp1g.delete();
    first = got.size();
    add_burst(2, 0, 1'b0, 1'b1);
    run_until_drained();
    queue_1g(rand_range(FRAME_MIN - 4, 300));
    ready_permille = 1000;
    repeat (400) @(posedge clk);
    check_merge(first, "G1G", "10G first");

    // Both paths under client backpressure, in any order of the paths
    ready_permille = 700;
    exp_frames.delete();
    exp1g.delete();
    first = got.size();
    for (int b = 0; b < 12; b++) begin
      add_burst(rand_range(1, 4), 0, 1'b0, 1'b1);
      queue_1g(rand_range(FRAME_MIN - 4, FRAME_MAX - 4));
      repeat (rand_range(20, 120)) @(posedge clk);
    end
    run_until_drained();
    ready_permille = 1000;
    repeat (1000) @(posedge clk);
    check_merge(first, "", "mixed under backpressure", 1'b1);

    // The same with the client keeping up, so that nothing is dropped
    exp_frames.delete();
    exp1g.delete();
    first = got.size();
    for (int b = 0; b < 12; b++) begin
      int len;
      len = rand_range(FRAME_MIN - 4, FRAME_MAX - 4);
      add_burst(rand_range(1, 4), 0, 1'b0, 1'b1);
      queue_1g(len);
      // The 1G path brings at most two bytes a cycle
      repeat (len / 2 + rand_range(0, 100)) @(posedge clk);
    end
    run_until_drained();
    repeat (1000) @(posedge clk);
    check_merge(first, "", "mixed");

    // 1G messages while 10G messages come. Back-to-back MPCP frames bring a
    // 10G message every few cycles, and the 1G messages come three at a time
    // so that they wait for each other as well.
    msg_ready_permille = 900;
    for (int b = 0; b < 30; b++) add_burst(rand_range(4, 12), 0, 1'b0, 1'b0, 1'b1);
    while (feed.size() != 0) begin
      for (int m = 0; m < 3; m++) push_msg1g(mpcp_kind_e'(rand_range(0, 2)), rand_range(0, 4) == 0);
      repeat (rand_range(30, 50)) @(posedge clk);
    end
    run_until_drained();
    msg_ready_permille = 1000;
    if (waits_for_10g == 0) begin
      $error("no 1G message had to wait for a 10G message");
      errors++;
    end

    // Lane 3: outcomes of every reason and runs of coding drops of one link
    for (int n = 0; n < 24; n++) begin
      int link;
      link = rand_range(0, 255);
      drive_out1g(us1g_reason_e'(n % 7), link, rand_range(0, 5) == 0, rand_range(0, 1) == 1);
      repeat (rand_range(3, 12)) @(posedge clk);
      for (int d = 0; d < rand_range(0, 5); d++) begin
        drive_code1g(link, 1'b0);
        repeat (3) @(posedge clk);
      end
      if (n % 5 == 0) drive_code1g(rand_range(0, 255), 1'b1);
      repeat (rand_range(36, 60)) @(posedge clk);
    end
    repeat (100) @(posedge clk);

    // Verdicts of the second source
    if (msg1g_index != exp_msgs1g.size()) begin
      $error("%0d 1G MPCP messages offered, expected %0d", msg1g_index, exp_msgs1g.size());
      errors++;
    end
    exp_events1g[EV_US_MPCP-EV1G_BASE] += msgs1g_taken;
    exp_events1g[EV_US_MPCP_DROP-EV1G_BASE] += msgs1g_refused;
    foreach (exp_events1g[i]) begin
      if (got_events1g[i] != exp_events1g[i]) begin
        $error("1G port event %0d pulsed %0d times, expected %0d", i + EV1G_BASE, got_events1g[i],
               exp_events1g[i]);
        errors++;
      end
    end
    if (exp_lane.size() != 0) begin
      $error("%0d lane 3 events never came", exp_lane.size());
      errors++;
    end
    $display("tb_us_mac: second source: %0d 1G frames merged, %0d 1G messages (%0d refused, %0d cycles waiting for a 10G message) among %0d 10G, %0d lane 3 events with %0d coding drops",
             seq1g, msg1g_index, msgs1g_refused, waits_for_10g, msgs10g_seen, lane_events, lane_code_drops);
  endtask

  // Events of the 10G path against the expected counts
  function automatic void check_events(string name);
    foreach (exp_events[i]) begin
      if (got_events[i] != exp_events[i]) begin
        $error("%s: event %0d counted %0d times, expected %0d", name, i, got_events[i], exp_events[i]);
        errors++;
      end
    end
  endfunction

  // Runs of starts, starts followed by invalid blocks and short terminated
  // frames between good frames, bursts that end
  // inside a frame at either slot, and one-block bursts after a burst that
  // left a frame open, in unicast and discovery windows
  task automatic run_code_runs();
    code_end_e ending;
    int lone[2];
    for (int b = 0; b < 200; b++) begin
      ending = code_end_e'(b % 5);
      add_code_burst(rand_range(0, 2) == 0, b % 7 != 6, rand_range(0, 1) == 1, ending,
                     ending inside {END_TRIPLE, END_SHORT} ? 1 : rand_range(0, 1));
      if (ending inside {END_CUT, END_STARTS, END_TRIPLE} && rand_range(0, 1) == 1) begin
        lone[b%2]++;
        add_lone_start(rand_range(0, 2) == 0, b % 2 == 1);
      end
      if (b % 16 == 15) run_until_drained();
    end
    run_until_drained();

    check_merge(0, "", "code runs");
    check_events("code runs");
    $display("tb_us_mac: code runs: %0d frames delivered, %0d coding drops, %0d and %0d one-block bursts in slots 0 and 1",
             got.size(), got_events[EV_US_CODE_DROP], lone[0], lone[1]);
    if (code_cycles[2] == 0 || code_cycles[3] == 0 || code_cycles_disc[2] == 0 || code_cycles_disc[3] == 0
        || lone[0] == 0 || lone[1] == 0) begin
      $error("code runs: a cycle with 2 or 3 drops in each window kind, or a one-block burst in each slot, never came");
      errors++;
    end
  endtask

  task automatic run_smoke();
    int skipped;
    int k;
    int unstalled;
    longint latency;
    bit matched[];

    // Reset in mid-traffic; whatever was in flight is lost
    add_burst(12, 150, 1'b0, 1'b0);
    repeat (rand_range(20, 400)) @(posedge clk);
    rst_n <= 1'b0;
    sweep_busy <= 1'b1;
    @(posedge clk);
    feed.delete();
    feed_tag.delete();
    feed_drops.delete();
    feed_dense.delete();
    feed_lead1.delete();
    exp_frames.delete();
    exp_msgs.delete();
    got.delete();
    got_open = 1'b0;
    msg_index = 0;
    msgs_taken = 0;
    msgs_refused = 0;
    foreach (exp_events[i]) exp_events[i] = 0;
    foreach (got_events[i]) got_events[i] = 0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    // Client frames that arrive during the sweep wait for its end
    add_burst(4, 0, 1'b0, 1'b1);
    repeat (256) @(posedge clk);
    sweep_busy <= 1'b0;
    run_until_drained();

    // Latency from the terminate block at the input to the first beat out
    tail_idle = 1'b0;
    add_burst(1, 0, 1'b0, 1'b1);
    run_until_drained();
    tail_idle = 1'b1;
    latency   = got[$].first_cycle - (last_in_cycle + 1);
    $display("tb_us_mac: %0d-byte frame, first beat %0d cycles after its terminate block",
             exp_frames[$].data.size() + 4, latency);

    // Directed: one frame of every length class at each start position
    for (int len = FRAME_MIN; len < FRAME_MIN + 20; len++) add_burst(1, 0, 1'b0, 1'b0);
    run_until_drained();

    // Random traffic with faults, light backpressure and a busy control plane
    ready_permille = 800;
    msg_ready_permille = 900;
    for (int b = 0; b < 60; b++) add_burst(rand_range(1, 12), 250, rand_range(0, 7) == 0, 1'b0);
    run_until_drained();
    unstalled = exp_frames.size();

    // Long client stalls, so that whole frames are dropped
    ready_permille = 30;
    msg_ready_permille = 1000;
    for (int b = 0; b < 25; b++) add_burst(rand_range(4, 12), 0, 1'b0, 1'b0);
    run_until_drained();
    ready_permille = 1000;
    repeat (2000) @(posedge clk);

    // Frames delivered in order, whole, each expected one delivered or dropped
    matched = new[exp_frames.size()];
    k = 0;
    foreach (got[i]) begin
      while (k < exp_frames.size() && !frame_matches(got[i], exp_frames[k])) k++;
      if (k == exp_frames.size()) begin
        $error("delivered frame %0d (%0d beats, link %0d) matches no expected frame", i,
               got[i].data.size(), got[i].link);
        errors++;
        break;
      end
      matched[k] = 1'b1;
      k++;
    end
    skipped = 0;
    foreach (matched[i]) begin
      if (!matched[i]) begin
        skipped++;
        exp_events[EV_US_FRAME]--;
        if (exp_frames[i].err) exp_events[EV_US_FEC_MARKED]--;
        if (i < unstalled && ready_permille == 1000) begin
          $error("frame %0d dropped before the client stalls", i);
          errors++;
        end
      end
    end
    exp_events[EV_US_OVERFLOW_DROP] = skipped;

    // Control plane
    if (msg_index != exp_msgs.size()) begin
      $error("%0d MPCP messages offered, expected %0d", msg_index, exp_msgs.size());
      errors++;
    end
    exp_events[EV_US_MPCP] = msgs_taken;
    exp_events[EV_US_MPCP_DROP] += msgs_refused;

    check_events("smoke");

    run_second_source();

    $display("tb_us_mac: events 19..27 %0d %0d %0d %0d %0d %0d %0d %0d %0d", got_events[19],
             got_events[20], got_events[21], got_events[22], got_events[23], got_events[24],
             got_events[25], got_events[26], got_events[27]);
    $display("tb_us_mac: %0d frames delivered, %0d dropped on overflow, %0d messages", got.size(),
             skipped, msg_index);
  endtask

  initial begin
    string name;
    if (!$value$plusargs("seed=%d", rng_state)) rng_state = {$urandom(), $urandom()};
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    rng_state = rng_state * 64'h9E37_79B9_7F4A_7C15 + 1;
    errors = 0;
    code_latency = -1;
    code_cycles = '{default: 0};
    code_cycles_disc = '{default: 0};
    msg_index = 0;
    ready_permille = 1000;
    msg_ready_permille = 1000;
    tail_idle = 1'b1;
    sweep_busy = 1'b0;
    beat1g = '0;
    beat1g_valid = 1'b0;
    frame1g = 1'b0;
    msg1g_valid = 1'b0;
    msg1g = '0;
    out1g = '0;
    code1g = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    case (name)
      "smoke": run_smoke();
      "code_runs": run_code_runs();
      default: begin
        $error("no test %s", name);
        errors++;
      end
    endcase
    check_code_done();

    $display("tb_us_mac: %s, %0d errors", name, errors);
    if (errors != 0) $fatal(1, "tb_us_mac: FAILED");
    $display("tb_us_mac: PASSED");
    $finish;
  end

endmodule
