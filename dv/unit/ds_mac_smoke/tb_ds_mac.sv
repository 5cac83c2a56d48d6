// Smoke testbench of bat_ds_mac and bat_time.
module tb_ds_mac;
  import bat_pkg::*;

  localparam int unsigned SEED = 32'h5EED_0001;
  localparam int THROUGHPUT_FRAMES = 400;
  localparam int MIXED_FRAMES = 200;
  localparam real THROUGHPUT_TARGET = 0.999;
  localparam int LINE_BYTES = 16;  // per cycle
  localparam int GAP_MIN = 9;
  localparam int GAP_MAX = 15;
  localparam int LEAD = 625;
  localparam int TAKE_TO_START = 4;  // cycles from a descriptor's ready to its /S/ block
  localparam int FAR = 100000;  // TQ, a first grant that is never late
  localparam int TIMEOUT_CYCLES = 2_000_000;
  localparam int DIRECTED_LENGTHS[18] = '{
      1,
      14,
      44,
      45,
      47,
      48,
      59,
      60,
      61,
      63,
      64,
      65,
      76,
      77,
      100,
      1500,
      1995,
      1996
  };

  typedef byte unsigned bytes_t[$];

  // CLOCK, RESET, TIME
  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  time_t now;
  logic  sweep_busy;
  llid_t sweep_addr;

  always #5 clk = ~clk;

  bat_time u_time (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_now       (now),
      .o_sweep_busy(sweep_busy),
      .o_sweep_addr(sweep_addr)
  );

  // DUT
  cfg_t cfg;
  logic [AXIS_W-1:0] tdata = '0;
  logic [AXIS_KEEP_W-1:0] tkeep = '0;
  logic tlast = 1'b0;
  logic [AXIS_USER_W-1:0] tuser = '0;
  logic tvalid = 1'b0;
  logic tready;
  logic [LLID_N-1:0] llid_registered;
  logic [LLID_N-1:0] llid_active;
  logic reg_valid = 1'b0;
  reg_desc_t reg_desc = '0;
  logic reg_ready;
  logic reg_sent_valid;
  reg_desc_t reg_sent;
  logic gate_valid = 1'b0;
  gate_desc_t gate_desc = '0;
  logic gate_ready;
  logic gate_done_valid;
  gate_done_t gate_done;
  xgmii_blk_t [SLOTS-1:0] xgmii;
  ds_side_t [SLOTS-1:0] side;
  evt_vec_t evt;

  bat_ds_mac u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_now            (now),
      .i_sweep_busy     (sweep_busy),
      .i_tdata          (tdata),
      .i_tkeep          (tkeep),
      .i_tlast          (tlast),
      .i_tuser          (tuser),
      .i_tvalid         (tvalid),
      .o_tready         (tready),
      .i_llid_registered(llid_registered),
      .i_llid_active    (llid_active),
      .i_reg_valid      (reg_valid),
      .i_reg            (reg_desc),
      .o_reg_ready      (reg_ready),
      .o_reg_sent_valid (reg_sent_valid),
      .o_reg_sent       (reg_sent),
      .i_gate_valid     (gate_valid),
      .i_gate           (gate_desc),
      .o_gate_ready     (gate_ready),
      .o_gate_done_valid(gate_done_valid),
      .o_gate_done      (gate_done),
      .o_xgmii          (xgmii),
      .o_side           (side),
      .o_evt            (evt)
  );

  // RANDOM NUMBERS
  // Own generator, so that every simulator draws the same sequence.
  int unsigned rng = SEED;

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'(rand32() % $unsigned(high - low + 1));
  endfunction

  // REFERENCE CRCS
  function automatic logic [31:0] crc32(input bytes_t data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc = crc ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic logic [7:0] crc8(input bytes_t data);
    logic [7:0] crc;
    logic fb;
    crc = '0;
    foreach (data[i]) begin
      for (int b = 0; b < 8; b++) begin
        fb  = crc[7] ^ data[i][b];
        crc = {crc[6:0], 1'b0} ^ (fb ? 8'h07 : 8'h00);
      end
    end
    return crc;
  endfunction

  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Errors are counted and reported at the end, so that one run shows them all.
  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // EXPECTED FRAMES
  typedef enum {
    OUT_SENT,
    OUT_ERROR,
    OUT_DROPPED
  } outcome_e;

  class client_frame;
    bytes_t data;
    llid_t link;
    bit bcast;
    bit user_err;
    int underrun_after;  // beats sent before TVALID falls, -1 for none
    outcome_e outcome;
  endclass

  class mpcp_frame;
    bit is_reg;
    reg_desc_t reg_d;
    gate_desc_t gate_d;
    bit cancel;
    longint take_cycle;
    cfg_t cfg_load;  // configuration of the cycle it was loaded in
    longint present_cycle = -1;
    longint load_cycle = -1;
    int loads = 0;
    logic [15:0] lead;  // GATE_LEAD of its late check
    tq_t ts_take;
    longint sop_cycle = -1;
  endclass

  client_frame client_expect[$];
  mpcp_frame reg_expect[$];
  mpcp_frame gate_expect[$];
  mpcp_frame gate_outcome[$];
  int expect_count[EV_N];
  int seen_count[EV_N];

  // CLIENT DRIVER
  // Beats wait in a queue and one clocked process shows them, so that the
  // handshake has no race in any simulator. A beat with valid clear is shown
  // for exactly one cycle.
  typedef struct packed {
    logic                   valid;
    logic [AXIS_W-1:0]      data;
    logic [AXIS_KEEP_W-1:0] keep;
    logic                   last;
    logic [AXIS_USER_W-1:0] user;
  } axis_beat_t;

  axis_beat_t beat_queue[$];

  always @(posedge clk) begin
    if (!tvalid || tready) begin
      if (beat_queue.size() > 0) begin
        axis_beat_t b;
        b = beat_queue.pop_front();
        tvalid <= b.valid;
        tdata  <= b.data;
        tkeep  <= b.keep;
        tlast  <= b.last;
        tuser  <= b.user;
      end else tvalid <= 1'b0;
    end
  end

  function automatic void send_frame(input client_frame f);
    int beats;
    axis_beat_t b;
    beats = (f.data.size() + 15) / 16;
    if (beats == 0) beats = 1;
    for (int j = 0; j < beats; j++) begin
      b = '0;
      for (int i = 0; i < 16; i++) begin
        if (16 * j + i < f.data.size()) begin
          b.data[8*i+:8] = f.data[16*j+i];
          b.keep[i] = 1'b1;
        end else begin
          b.data[8*i+:8] = 8'(rand32());
        end
      end
      if (j == f.underrun_after) beat_queue.push_back('0);
      b.valid = 1'b1;
      b.last  = j == beats - 1;
      b.user  = {f.user_err && j == beats - 1, f.bcast, f.link};
      beat_queue.push_back(b);
    end
  endfunction

  function automatic client_frame make_frame(input int length, input llid_t link, input bit bcast,
                                             input bit user_err, input int underrun_after);
    client_frame f;
    f = new();
    for (int i = 0; i < length; i++) f.data.push_back(8'(rand32()));
    if (length > 13 && f.data[12] == 8'h88) f.data[12] = 8'h08;
    f.link = link;
    f.bcast = bcast;
    f.user_err = user_err;
    f.underrun_after = underrun_after;
    if (!bcast && !llid_registered[link]) begin
      f.outcome = OUT_DROPPED;
      expect_count[EV_DS_UNREG_DROP]++;
    end else if (length > 1996) begin
      f.outcome = OUT_ERROR;
      expect_count[EV_DS_OVERSIZE]++;
    end else if (underrun_after >= 0) begin
      f.outcome = OUT_ERROR;
      expect_count[EV_DS_UNDERRUN]++;
    end else if (user_err) begin
      f.outcome = OUT_ERROR;
      expect_count[EV_DS_CLIENT_ERR]++;
    end else f.outcome = OUT_SENT;
    if (f.outcome != OUT_DROPPED) expect_count[EV_DS_FRAME]++;
    return f;
  endfunction

  task automatic client(input int length, input llid_t link, input bit bcast = 1'b0,
                        input bit user_err = 1'b0, input int underrun_after = -1);
    client_frame f;
    f = make_frame(length, link, bcast, user_err, underrun_after);
    if (f.outcome != OUT_DROPPED) client_expect.push_back(f);
    send_frame(f);
  endtask

  // MPCP DRIVERS
  mpcp_frame reg_queue [$];
  mpcp_frame gate_queue[$];

  // Candidate model. A descriptor is loaded in the first cycle it is
  // presented while no other MPCP frame waits and none was sent in the two
  // cycles before, and a REGISTER presented while a GATE waits is loaded in
  // its place. A frame waits up to and including the cycle of its take, so a
  // displaced GATE is loaded again in the third cycle after the REGISTER's
  // take. A cancelled GATE is not sent and holds nothing back.
  typedef enum {
    CAND_NONE,
    CAND_REG,
    CAND_GATE
  } cand_e;

  cand_e cand = CAND_NONE;
  int load_hold = 0;  // cycles left in which nothing loads after a frame is sent
  longint sample_change = -1;  // cycle of the last i_cfg change of the sampling test
  longint last_reg_take = -1;
  bit sample_mode = 1'b0;
  // GATE_LEAD of i_cfg one and two cycles back. A take in t is checked with
  // the value of t - 2, which a write completing in t - 3 has set.
  logic [15:0] lead_1 = 16'(LEAD);
  logic [15:0] lead_2 = 16'(LEAD);

  function automatic bit gate_cancelled(input mpcp_frame m);
    tq_t ts;
    ts = time_round(time_add(now, 32'd3, 3'd1));
    return tq_before(m.gate_d.grants[0].start, ts + tq_t'(lead_2)) ||
        (!m.gate_d.disc && !llid_active[m.gate_d.llid]);
  endfunction

  function automatic void load(input mpcp_frame m);
    m.cfg_load   = cfg;
    m.load_cycle = cycle;
    m.loads++;
  endfunction

  // The GATE check uses the timestamp the frame would carry: localTime of
  // the cycle its /S/ block leaves, four cycles after the take.
  int gates_sent_at_boundary = 0;
  int gates_late_at_boundary = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cand = CAND_NONE;
      load_hold = 0;
    end else begin
      if (reg_valid && reg_queue[0].present_cycle < 0) reg_queue[0].present_cycle = cycle;
      if (gate_valid && gate_queue[0].present_cycle < 0) gate_queue[0].present_cycle = cycle;
      if (sample_mode && ((reg_valid && reg_ready && cand != CAND_REG)
          || (gate_valid && gate_ready && cand != CAND_GATE)))
        fail($sformatf("take of a descriptor that is not the loaded candidate (%s)", cand.name()));
      if ((reg_valid && reg_ready) || (gate_valid && gate_ready)) begin
        cand = CAND_NONE;
        load_hold = (reg_valid && reg_ready) || !gate_cancelled(gate_queue[0]) ? 2 : 0;
      end else if (load_hold > 0) load_hold--;
      else if (reg_valid && cand != CAND_REG) begin
        cand = CAND_REG;
        load(reg_queue[0]);
      end else if (gate_valid && cand == CAND_NONE) begin
        cand = CAND_GATE;
        load(gate_queue[0]);
      end
    end

    if (reg_valid && reg_ready) begin
      mpcp_frame m;
      m = reg_queue.pop_front();
      m.take_cycle = cycle;
      last_reg_take = cycle;
      reg_expect.push_back(m);
      expect_count[EV_DS_REG_SENT]++;
    end
    if (gate_valid && gate_ready) begin
      mpcp_frame m;
      tq_t ts;
      m = gate_queue.pop_front();
      m.take_cycle = cycle;
      ts = time_round(time_add(now, 32'd3, 3'd1));
      m.ts_take = ts;
      m.lead = lead_2;
      m.cancel = gate_cancelled(m);
      if (m.gate_d.grants[0].start - ts == tq_t'(lead_2)) gates_sent_at_boundary++;
      if (m.gate_d.grants[0].start - ts == tq_t'(lead_2) - 1) gates_late_at_boundary++;
      gate_outcome.push_back(m);
      if (m.cancel) expect_count[EV_DS_GATE_CANCEL]++;
      else begin
        gate_expect.push_back(m);
        expect_count[EV_DS_GATE_SENT]++;
      end
    end
    reg_valid  <= reg_queue.size() > 0;
    gate_valid <= gate_queue.size() > 0;
    if (reg_queue.size() > 0) reg_desc <= reg_queue[0].reg_d;
    if (gate_queue.size() > 0) gate_desc <= gate_queue[0].gate_d;
    lead_2 = lead_1;
    lead_1 = cfg.gate_lead;
  end

  task automatic send_register(input llid_t llid, input logic [7:0] flags);
    mpcp_frame m;
    m = new();
    m.is_reg = 1'b1;
    m.reg_d.mac = {16'h0A0B, rand32()};
    m.reg_d.llid = llid;
    m.reg_d.flags = flags;
    m.reg_d.pending = 8'(rand_range(0, 7));
    m.reg_d.rate_1g = 1'b0;
    m.reg_d.fec = 1'b0;
    m.cfg_load = cfg;
    reg_queue.push_back(m);
  endtask

  // The first grant starts `ahead` TQ after the current localTime.
  task automatic send_gate(input llid_t llid, input bit disc, input int count, input int ahead);
    mpcp_frame m;
    m = new();
    m.is_reg = 1'b0;
    m.gate_d.disc = disc;
    m.gate_d.llid = llid;
    m.gate_d.count = 3'(count);
    m.gate_d.win_idx = 9'(rand32());
    m.gate_d.rate_1g = 1'b0;
    for (int g = 0; g < GATE_GRANTS_MAX; g++) begin
      m.gate_d.grants[g].start = now.tq + tq_t'(ahead) + 32'(1000 * g);
      m.gate_d.grants[g].len   = 16'(rand_range(100, 4000));
    end
    m.cfg_load = cfg;
    gate_queue.push_back(m);
  endtask

  // GATE OUTCOMES AND REGISTER ECHO
  int gate_done_seen = 0;
  int reg_sent_seen = 0;

  always @(posedge clk) begin
    if (rst_n && gate_done_valid) begin
      mpcp_frame m;
      gate_done_seen++;
      if (gate_outcome.size() == 0) fail("gate_done without a GATE taken");
      else begin
        m = gate_outcome.pop_front();
        if (gate_done.cancelled != m.cancel || gate_done.win_idx != m.gate_d.win_idx
            || gate_done.count != m.gate_d.count)
          fail($sformatf(
               "gate_done %p, expected cancel %0d win %0d", gate_done, m.cancel, m.gate_d.win_idx));
      end
    end
    if (rst_n && reg_sent_valid) begin
      reg_sent_seen++;
      // The REGISTER on the line is checked when it ends, after this pulse.
      if (reg_expect.size() == 0 || reg_sent != reg_expect[0].reg_d)
        fail("o_reg_sent does not echo the next REGISTER");
    end
  end

  // EVENTS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < EV_N; e++) if (evt[e]) seen_count[e]++;
    end
  end

  // LINE MONITOR
  // Decodes the XGMII stream, checks every frame, and mirrors the PCS
  // codeword phase, deletion deficit and displaced blocks.
  bit mon_in_frame = 1'b0;
  int mon_error_left = 0;
  int mon_gap = -1;
  int mon_gap_kept = 0;
  bytes_t mon_bytes;
  tq_t mon_sop_ts;
  longint mon_sop_cycle;
  int pcs_phase = 0;
  int pcs_deficit = 0;
  int pcs_bound = CW_PAR;
  int pcs_max_deficit = 0;
  int gaps[$];
  bit measuring = 1'b0;
  longint sop_cycles[$];
  int sop_lengths[$];

  function automatic void check_mpcp(input bytes_t payload, input tq_t ts_expected,
                                     input logic [15:0] llid);
    mpcp_frame m;
    bytes_t want;
    bit is_reg;
    tq_t ts;
    is_reg = payload[15] == 8'h05;
    if (is_reg) begin
      if (reg_expect.size() == 0) begin
        fail("unexpected REGISTER");
        return;
      end
      m = reg_expect.pop_front();
    end else begin
      if (gate_expect.size() == 0) begin
        fail("unexpected GATE");
        return;
      end
      m = gate_expect.pop_front();
    end

    for (int i = 0; i < 60; i++) want.push_back(8'h00);
    for (int i = 0; i < 6; i++) begin
      want[i]   = is_reg ? m.reg_d.mac[47-8*i-:8] : MPCP_DA[47-8*i-:8];
      want[6+i] = m.cfg_load.olt_mac[47-8*i-:8];
    end
    want[12] = 8'h88;
    want[13] = 8'h08;
    want[15] = is_reg ? 8'h05 : 8'h02;
    ts = {payload[16], payload[17], payload[18], payload[19]};
    for (int i = 16; i < 20; i++) want[i] = payload[i];
    if (is_reg) begin
      logic [15:0] sync_time;
      logic [15:0] laser_on;
      logic [15:0] laser_off;
      sync_time = m.reg_d.rate_1g ? m.cfg_load.sync_time_1g : m.cfg_load.sync_time;
      laser_on  = m.reg_d.rate_1g ? m.cfg_load.laser_on_1g : m.cfg_load.laser_on;
      laser_off = m.reg_d.rate_1g ? m.cfg_load.laser_off_1g : m.cfg_load.laser_off;
      want[21]  = m.reg_d.llid;
      want[22]  = m.reg_d.flags;
      want[23]  = sync_time[15:8];
      want[24]  = sync_time[7:0];
      want[25]  = m.reg_d.pending;
      want[26]  = laser_on[15:8];
      want[27]  = laser_on[7:0];
      want[28]  = laser_off[15:8];
      want[29]  = laser_off[7:0];
      want[30]  = {7'b0, m.reg_d.flags == REG_FLAG_REGISTER && m.reg_d.fec};
      if (llid != LLID_BCAST) fail("REGISTER without the broadcast LLID");
    end else begin
      want[20] = {3'b0, m.gate_d.disc && m.gate_d.rate_1g, m.gate_d.disc, m.gate_d.count};
      for (int g = 0; g < int'(m.gate_d.count); g++) begin
        for (int i = 0; i < 4; i++) want[21+6*g+i] = m.gate_d.grants[g].start[31-8*i-:8];
        want[25+6*g] = m.gate_d.grants[g].len[15:8];
        want[26+6*g] = m.gate_d.grants[g].len[7:0];
      end
      if (m.gate_d.disc) begin
        logic [15:0] sync_time;
        sync_time = m.gate_d.rate_1g ? m.cfg_load.sync_time_1g : m.cfg_load.sync_time;
        want[27]  = sync_time[15:8];
        want[28]  = sync_time[7:0];
      end
      if (llid != (m.gate_d.disc ? LLID_BCAST : {8'h00, m.gate_d.llid}))
        fail("GATE with the wrong preamble LLID");
      if (tq_before(m.gate_d.grants[0].start, ts + tq_t'(m.lead)))
        fail("GATE sent later than its lead");
    end
    m.sop_cycle = mon_sop_cycle;
    if (payload != want) begin
      fail($sformatf("MPCP frame content %p, expected %p", payload, want));
      if (sample_mode) begin
        $display("  %0s presented in %0d, last loaded in %0d of %0d loads, taken in %0d",
                 is_reg ? "REGISTER" : "GATE", m.present_cycle, m.load_cycle, m.loads,
                 m.take_cycle);
        $display("  i_cfg changed in %0d, last REGISTER taken in %0d", sample_change,
                 last_reg_take);
      end
    end
    if (mon_sop_cycle != m.take_cycle + TAKE_TO_START)
      fail($sformatf("MPCP /S/ %0d cycles after its take", mon_sop_cycle - m.take_cycle));
    if (ts != ts_expected)
      fail($sformatf("MPCP timestamp %0d, localTime of its /S/ rounds to %0d", ts, ts_expected));
  endfunction

  function automatic void finish_frame(input bit errored);
    bytes_t pre;
    bytes_t payload;
    logic [15:0] llid;
    client_frame f;
    // An error block may take the place of the last preamble bytes.
    if (!errored || mon_bytes.size() >= 7) begin
      for (int i = 0; i < 6; i++) pre.push_back(mon_bytes[i]);
      llid = {mon_bytes[4], mon_bytes[5]};
      if (mon_bytes.size() < 7 || mon_bytes[0] != 8'h55 || mon_bytes[1] != 8'hD5
          || mon_bytes[2] != 8'h55 || mon_bytes[3] != 8'h55)
        fail($sformatf("bad preamble %p", mon_bytes));
      if (crc8(pre[1:5]) != mon_bytes[6]) fail("preamble CRC-8 wrong");
    end

    if (errored) begin
      if (client_expect.size() == 0) begin
        fail("errored frame not expected");
        return;
      end
      f = client_expect.pop_front();
      if (f.outcome != OUT_ERROR) fail("frame ended with /E/ but was good");
      for (int i = 7; i < mon_bytes.size(); i++) begin
        if (i - 7 >= f.data.size() || mon_bytes[i] != f.data[i-7])
          fail("errored frame data differ");
      end
      return;
    end

    for (int i = 7; i < mon_bytes.size() - 4; i++) payload.push_back(mon_bytes[i]);
    if (crc32(payload) != {mon_bytes[$], mon_bytes[$-1], mon_bytes[$-2], mon_bytes[$-3]})
      fail($sformatf("FCS wrong on a %0d-byte frame", payload.size()));
    if (payload.size() < 60 || payload.size() > 1996)
      fail($sformatf("frame of %0d bytes", payload.size()));

    if (payload.size() >= 16 && payload[12] == 8'h88 && payload[13] == 8'h08) begin
      check_mpcp(payload, mon_sop_ts, llid);
      return;
    end

    if (client_expect.size() == 0) begin
      fail("client frame not expected");
      return;
    end
    f = client_expect.pop_front();
    if (f.outcome != OUT_SENT) fail("errored frame sent whole");
    if (llid != (f.bcast ? LLID_BCAST : {8'h00, f.link}))
      fail($sformatf(
           "client frame LLID %04x, expected %04x", llid, f.bcast ? LLID_BCAST : {8'h00, f.link}));
    for (int i = 0; i < payload.size(); i++) begin
      if (payload[i] != (i < f.data.size() ? f.data[i] : 8'h00)) begin
        fail($sformatf("client frame byte %0d is %02x", i, payload[i]));
        break;
      end
    end
    if (payload.size() != (f.data.size() < 60 ? 60 : f.data.size()))
      fail($sformatf("client frame of %0d bytes sent as %0d", f.data.size(), payload.size()));
    if (measuring) sop_lengths.push_back(payload.size() + 4);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_in_frame = 1'b0;
      mon_error_left = 0;
      mon_gap = -1;
      pcs_phase = 0;
      pcs_deficit = 0;
      // Idle blocks alone displace up to one codeword's parity.
      pcs_bound = CW_PAR;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        bit idle;
        bit deleted;
        idle = xgmii[s].ctrl == 8'hFF && xgmii[s].data == {8{XC_IDLE}};
        deleted = !sweep_busy && idle && pcs_deficit != 0;

        // PCS mirror of this block
        if (!sweep_busy) begin
          if (side[s].sop) begin
            if (pcs_deficit != 0 || pcs_phase != int'(side[s].phase))
              fail($sformatf(
                   "/S/ at phase %0d deficit %0d, sideband phase %0d",
                   pcs_phase,
                   pcs_deficit,
                   side[s].phase
                   ));
            pcs_bound = int'(side[s].bound);
          end
          if (idle && pcs_deficit != 0) pcs_deficit--;
          else if (pcs_phase == CW_DATA - 1) begin
            pcs_phase = 0;
            pcs_deficit += CW_PAR;
          end else pcs_phase++;
          if (pcs_deficit > pcs_bound)
            fail($sformatf("displaced blocks %0d past the bound %0d", pcs_deficit, pcs_bound));
          if (pcs_deficit > pcs_max_deficit) pcs_max_deficit = pcs_deficit;
        end else if (!idle || side[s].sop) fail("frame data during the sweep");

        // Characters
        for (int j = 0; j < 8; j++) begin
          logic ctrl;
          logic [7:0] ch;
          ctrl = xgmii[s].ctrl[j];
          ch   = xgmii[s].data[8*j+:8];
          if (mon_error_left > 0) begin
            if (!ctrl || ch != XC_ERROR) fail("error block not eight /E/");
            mon_error_left--;
          end else if (!mon_in_frame) begin
            if (ctrl && ch == XC_START) begin
              if (j % 4 != 0) fail("/S/ not in lane 0 or 4");
              if (mon_gap >= 0 && mon_gap < GAP_MIN) fail($sformatf("gap of %0d bytes", mon_gap));
              // Back to back, the gap left after the PCS deletes the held
              // blocks is the Deference gap alone.
              if (measuring && mon_gap >= 0 && sop_cycles.size() > 0) begin
                if (mon_gap_kept < GAP_MIN || mon_gap_kept > GAP_MAX)
                  fail($sformatf("back-to-back gap of %0d bytes", mon_gap_kept));
                gaps.push_back(mon_gap_kept);
              end
              if (!side[s].sop) fail("/S/ without sideband");
              mon_in_frame = 1'b1;
              mon_bytes.delete();
              mon_sop_ts = time_round(now);
              mon_sop_cycle = cycle;
              if (measuring) sop_cycles.push_back(cycle);
            end else if (ctrl && ch == XC_IDLE) begin
              if (mon_gap >= 0) mon_gap++;
              if (!deleted) mon_gap_kept++;
            end else fail($sformatf("character %02x outside a frame", ch));
          end else if (!ctrl) mon_bytes.push_back(ch);
          else if (ch == XC_TERM) begin
            finish_frame(1'b0);
            mon_in_frame = 1'b0;
            mon_gap = 1;
            mon_gap_kept = 1;
          end else if (ch == XC_ERROR) begin
            if (j != 0) fail("/E/ not at a block start");
            finish_frame(1'b1);
            mon_in_frame = 1'b0;
            mon_error_left = 7;
            mon_gap = -1;
          end else fail($sformatf("control %02x inside a frame", ch));
        end
      end
    end
  end

  // TIME CHECKS
  int sweep_cycles = 0;
  time_t now_prev;
  bit now_started = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_cycles = 0;
      now_started  = 1'b0;
    end else begin
      if (sweep_busy) begin
        if (int'(sweep_addr) != sweep_cycles) fail("sweep address out of step");
        sweep_cycles++;
      end
      if (!now_started) begin
        if (now != '0) fail("localTime not zero after reset");
        now_started = 1'b1;
      end else if (5 * (now.tq - now_prev.tq) + 32'(now.fifth) != 32'(now_prev.fifth) + 4)
        fail("localTime did not advance by four fifths");
      now_prev = now;
    end
  end

  // SEQUENCE
  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    while ((client_expect.size() > 0 || beat_queue.size() > 0 || reg_queue.size() > 0 || gate_queue.size() > 0
            || reg_expect.size() > 0 || gate_expect.size() > 0 || mon_in_frame) && n < limit) begin
      @(posedge clk);
      n++;
    end
    repeat (20) @(posedge clk);
    if (n >= limit) fail("traffic did not drain");
  endtask

  function automatic void check_events();
    for (int e = 0; e <= EV_DS_REG_SENT; e++) begin
      if (seen_count[e] != expect_count[e])
        fail($sformatf(
             "event %0d counted %0d times, expected %0d", e, seen_count[e], expect_count[e]));
    end
    if (gate_outcome.size() != 0) fail("GATE outcomes missing");
  endfunction

  function automatic llid_t registered_link();
    return llid_t'(2 * rand_range(0, 63));
  endfunction

  // SAMPLING OF CONFIGURATION
  // The sampling test changes i_cfg at the negative edge, so a value set in
  // cycle c is the one the unit samples at the edge that ends c. A register
  // write that completes in cycle w shows on i_cfg from cycle w + 1, so a
  // change in cycle c stands for a write that completes in c - 1.
  typedef enum {
    SC_REG,
    SC_DISC,
    SC_DISPLACE
  } scenario_e;

  localparam int NO_CHANGE = 100000;
  localparam int CLIENT_LENGTH = 1996;

  int edge_hits[3][2][2];  // scenario, client frame, change in the load cycle or the next
  int lead_hits[2][2][5];  // client frame, raise or lower, change cycle less take cycle plus 3
  int wait_hits[2];  // GATE_LEAD raised and lowered while a GATE waits, by outcome
  int sample_cases = 0;
  int take_after[2] = '{2, 120};  // take cycle less presentation, from the last case

  task automatic to_cycle(input longint c);
    @(negedge clk);
    while (cycle < c) @(negedge clk);
    if (cycle != c) fail($sformatf("sequence missed cycle %0d", c));
  endtask

  function automatic logic [15:0] other16(input logic [15:0] old, input int low, input int high);
    logic [15:0] value;
    do begin
      value = 16'(rand_range(low, high));
    end while (value[15:8] == old[15:8] || value[7:0] == old[7:0]);
    return value;
  endfunction

  // Every field of a REGISTER or discovery GATE, each byte changed
  function automatic cfg_t changed_cfg(input cfg_t old);
    cfg_t next;
    next = old;
    do begin
      next.olt_mac[31:0] = rand32();
    end while (next.olt_mac[31:24] == old.olt_mac[31:24] ||
               next.olt_mac[23:16] == old.olt_mac[23:16] ||
               next.olt_mac[15:8] == old.olt_mac[15:8] || next.olt_mac[7:0] == old.olt_mac[7:0]);
    next.sync_time_1g = other16(old.sync_time_1g, 4, 16383);
    next.laser_on_1g = other16(old.laser_on_1g, 0, 16383);
    next.laser_off_1g = other16(old.laser_off_1g, 0, 65535);
    next.sync_time = other16(old.sync_time, 0, 65535);
    next.laser_on = other16(old.laser_on, 0, 65535);
    next.laser_off = other16(old.laser_off, 0, 65535);
    return next;
  endfunction

  function automatic void random_mpcp_cfg();
    cfg.olt_mac = {16'(rand32()), rand32()};
    cfg.sync_time_1g = 16'(rand_range(4, 16383));
    cfg.laser_on_1g = 16'(rand_range(0, 16383));
    cfg.laser_off_1g = 16'(rand32());
    cfg.sync_time = 16'(rand32());
    cfg.laser_on = 16'(rand32());
    cfg.laser_off = 16'(rand32());
  endfunction

  function automatic mpcp_frame new_register();
    mpcp_frame m;
    m = new();
    m.is_reg = 1'b1;
    m.reg_d.mac = {16'(rand32()), rand32()};
    m.reg_d.llid = llid_t'(rand32());
    m.reg_d.flags = rand_range(0, 3) == 0 ? REG_FLAG_DENY : REG_FLAG_REGISTER;
    m.reg_d.pending = 8'(rand32());
    m.reg_d.rate_1g = 1'b1;
    m.reg_d.fec = rand_range(0, 1) == 1;
    m.cfg_load = cfg;
    return m;
  endfunction

  function automatic mpcp_frame new_gate(input bit disc, input tq_t start);
    mpcp_frame m;
    m = new();
    m.gate_d.disc = disc;
    m.gate_d.llid = disc ? '0 : registered_link();
    m.gate_d.count = disc ? 3'd1 : 3'(rand_range(1, GATE_GRANTS_MAX));
    m.gate_d.win_idx = 9'(rand32());
    m.gate_d.rate_1g = disc;
    for (int g = 0; g < GATE_GRANTS_MAX; g++) begin
      m.gate_d.grants[g].start = start + 32'(1000 * g);
      m.gate_d.grants[g].len   = 16'(rand_range(100, 4000));
    end
    m.cfg_load = cfg;
    return m;
  endfunction

  // Starts a client frame and returns in its third cycle on the line
  task automatic start_client();
    int n;
    client(CLIENT_LENGTH, registered_link());
    n = 0;
    while (!mon_in_frame && n < 200) begin
      @(negedge clk);
      n++;
    end
    if (!mon_in_frame) fail("client frame did not start");
    repeat (2) @(negedge clk);
  endtask

  // One write of the frame fields in cycle present + offset. The first
  // descriptor is presented in present, and for SC_DISPLACE a REGISTER
  // follows while the 1G discovery GATE waits.
  task automatic sample_case(input scenario_e scenario, input bit with_client, input int offset,
                             inout int span);
    mpcp_frame first;
    mpcp_frame second;
    mpcp_frame frames[$];
    cfg_t next;
    longint base;
    longint present;
    longint second_push;
    longint change;
    longint last;

    wait_idle(5000);
    @(negedge clk);
    random_mpcp_cfg();
    next = changed_cfg(cfg);
    if (with_client) start_client();
    base = cycle + 4;
    present = base + 1;
    change = present + offset;
    second_push = with_client ? base + 6 : base + 1;
    if (scenario == SC_REG) first = new_register();
    else first = new_gate(1'b1, now.tq + FAR);
    frames.push_back(first);
    if (scenario == SC_DISPLACE) begin
      second = new_register();
      frames.push_back(second);
    end
    last = change > second_push ? change : second_push;

    for (longint x = cycle + 1; x <= last; x++) begin
      to_cycle(x);
      if (x == base) begin
        if (first.is_reg) reg_queue.push_back(first);
        else gate_queue.push_back(first);
      end
      if (scenario == SC_DISPLACE && x == second_push) reg_queue.push_back(second);
      if (x == change) begin
        cfg = next;
        sample_change = x;
      end
    end
    wait_idle(5000);
    check_events();
    sample_cases++;

    if (first.present_cycle != present)
      fail($sformatf("descriptor presented in %0d, not %0d", first.present_cycle, present));
    if (scenario == SC_DISPLACE && first.loads < 2)
      fail("the REGISTER was not presented while the GATE waited");
    foreach (frames[i]) begin
      if (frames[i].sop_cycle < 0) fail("MPCP frame not seen on the line");
      else if (int'(frames[i].sop_cycle - present) > span)
        span = int'(frames[i].sop_cycle - present);
      if (change == frames[i].load_cycle) edge_hits[scenario][with_client][0]++;
      if (change == frames[i].load_cycle + 1) edge_hits[scenario][with_client][1]++;
    end
  endtask

  task automatic sample_sweep(input scenario_e scenario, input bit with_client);
    int span;
    span = 0;
    for (int offset = -2; offset <= span + 1 && offset < 400; offset++)
      sample_case(scenario, with_client, offset, span);
    $display("%0s %0s: write cycles from p - 2 to p + %0d, last MPCP /S/ at p + %0d",
             scenario.name(), with_client ? "behind a client frame" : "on an idle line", span + 1,
             span);
  endtask

  // A unicast GATE whose first grant starts margin TQ after its predicted
  // timestamp, with GATE_LEAD changed in up to two cycles given from the
  // predicted take.
  task automatic lead_case(input bit with_client, input logic [15:0] lead_old, input int margin,
                           input int offset_a, input logic [15:0] lead_a, input int offset_b,
                           input logic [15:0] lead_b, output mpcp_frame gate,
                           output longint change_a, output longint change_b);
    longint base;
    longint present;
    longint predicted;
    longint last;
    longint fifths;
    tq_t ts;

    wait_idle(5000);
    @(negedge clk);
    cfg.gate_lead = lead_old;
    repeat (4) @(negedge clk);
    if (with_client) start_client();
    base = cycle + 4;
    present = base + 1;
    predicted = present + take_after[with_client];
    change_a = predicted + offset_a;
    change_b = offset_b == NO_CHANGE ? -1 : predicted + offset_b;
    last = change_a > change_b ? change_a : change_b;
    if (last < base) last = base;

    for (longint x = cycle + 1; x <= last; x++) begin
      to_cycle(x);
      if (x == base) begin
        // localTime of the /S/ block, four cycles after the predicted take
        fifths = 5 * longint'(now.tq) + longint'(now.fifth) + 4 * (predicted + 4 - base);
        ts = tq_t'((fifths + 2) / 5);
        gate = new_gate(1'b0, ts + tq_t'(margin));
        gate_queue.push_back(gate);
      end
      if (x == change_a) cfg.gate_lead = lead_a;
      if (x == change_b) cfg.gate_lead = lead_b;
    end
    wait_idle(5000);
    check_events();
    sample_cases++;
    if (gate.take_cycle <= 0) fail("GATE not taken");
    else take_after[with_client] = int'(gate.take_cycle - gate.present_cycle);
    cfg.gate_lead = 16'(LEAD);
  endtask

  function automatic bit late(input mpcp_frame gate, input logic [15:0] lead);
    return tq_before(gate.gate_d.grants[0].start, gate.ts_take + tq_t'(lead));
  endfunction

  // One change of GATE_LEAD in each cycle from three before the take to
  // the one after it, raised and lowered. On an idle line the first grant
  // sits exactly at the edge and the step is 1 TQ, behind a client frame
  // the step is 75 TQ.
  task automatic lead_sweep(input bit with_client);
    mpcp_frame gate;
    longint change_a;
    longint change_b;
    logic [15:0] low;
    logic [15:0] high;
    int margin;
    int d;
    low  = 16'(LEAD);
    high = with_client ? 16'(LEAD + 75) : 16'(LEAD + 1);
    for (int round = 0; round < 8; round++) begin
      for (int raise = 0; raise < 2; raise++) begin
        for (int offset = -3; offset <= 1; offset++) begin
          if (lead_hits[with_client][raise][offset+3] > 0) continue;
          margin = with_client ? LEAD + 37 : LEAD;
          if (raise == 1)
            lead_case(with_client, low, margin, offset, high, NO_CHANGE, '0, gate, change_a,
                      change_b);
          else
            lead_case(with_client, high, margin, offset, low, NO_CHANGE, '0, gate, change_a,
                      change_b);
          d = int'(change_a - gate.take_cycle);
          if (d >= -3 && d <= 1 && late(gate, low) != late(gate, high))
            lead_hits[with_client][raise][d+3]++;
        end
      end
    end
  endtask

  // GATE_LEAD raised and lowered again while the GATE waits behind a client
  // frame, both changes decided before the take.
  task automatic lead_waits();
    mpcp_frame gate;
    longint change_a;
    longint change_b;
    for (int i = 0; i < 4; i++) begin
      if (i % 2 == 0)
        lead_case(1'b1, 16'(LEAD), LEAD + 37, -50, 16'd2000, -20, 16'(LEAD), gate, change_a,
                  change_b);
      else
        lead_case(1'b1, 16'(LEAD + 75), LEAD + 37, -50, 16'd0, -20, 16'(LEAD + 75), gate, change_a,
                  change_b);
      if (change_a >= gate.present_cycle && change_b <= gate.take_cycle - 3 && late(
              gate, i % 2 == 0 ? 16'd2000 : 16'd0
          ) != gate.cancel)
        wait_hits[gate.cancel]++;
    end
  endtask

  task automatic sample_test();
    int seed;
    if ($value$plusargs("seed=%d", seed)) rng = rng ^ (32'(seed) * 32'h9E37_79B9);
    if (rng == 0) rng = SEED;
    for (int with_client = 0; with_client < 2; with_client++) begin
      sample_sweep(SC_REG, 1'(with_client));
      sample_sweep(SC_DISC, 1'(with_client));
      sample_sweep(SC_DISPLACE, 1'(with_client));
    end
    for (int with_client = 0; with_client < 2; with_client++) lead_sweep(1'(with_client));
    lead_waits();

    foreach (edge_hits[s, c, e])
      if (edge_hits[s][c][e] == 0)
        fail($sformatf(
             "no write in the %s cycle of a load, scenario %0d, client frame %0d",
             e == 0 ? "same" : "next",
             s,
             c
             ));
    foreach (lead_hits[c, r, d])
      if (lead_hits[c][r][d] == 0)
        fail($sformatf(
             "no deciding GATE_LEAD %s in take %0d, client frame %0d",
             r == 1 ? "raise" : "lowering",
             d - 3,
             c
             ));
    if (wait_hits[0] == 0 || wait_hits[1] == 0)
      fail("GATE_LEAD not raised and lowered while a GATE waited, for each outcome");
    $display("sampling: %0d cases, GATE_LEAD hits %p, raise and lowering while waiting %p",
             sample_cases, lead_hits, wait_hits);
  endtask

  initial begin
    string test;
    if ($value$plusargs("test=%s", test)) begin
      if (test == "mpcp_sample") sample_mode = 1'b1;
      else $fatal(1, "tb_ds_mac: unknown test %s", test);
    end
    cfg = '0;
    cfg.olt_mac = 48'h02BA_0000_0001;
    cfg.laser_on = 16'd32;
    cfg.laser_off = 16'd32;
    cfg.sync_time = 16'd50;
    cfg.gate_lead = 16'(LEAD);
    llid_registered = '0;
    llid_active = '0;
    for (int i = 0; i < 128; i++) begin
      llid_registered[2*i] = 1'b1;
      llid_active[2*i] = 1'b1;
    end
    llid_active[1] = 1'b1;  // registering

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // A client that was not reset sends the end of a frame during the sweep.
    begin
      client_frame f;
      f = make_frame(100, 8'd2, 1'b0, 1'b0, -1);
      expect_count[EV_DS_FRAME]--;
      expect_count[EV_DS_RESET_DISCARD]++;
      send_frame(f);
    end
    while (beat_queue.size() > 0 || tvalid) @(posedge clk);
    if (sweep_cycles != LLID_N) fail($sformatf("sweep lasted %0d cycles", sweep_cycles));

    if (sample_mode) begin
      sample_test();
      wait_idle(5000);
      check_events();
      if (errors == 0) $display("PASS ds_mac_mpcp_sample");
      else $display("FAIL ds_mac_mpcp_sample: %0d errors", errors);
      $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
      if (errors != 0) $fatal(1, "ds_mac_mpcp_sample failed");
      $finish;
    end

    // Directed client frames
    foreach (DIRECTED_LENGTHS[i]) client(DIRECTED_LENGTHS[i], registered_link());
    client(200, 8'd3);  // not registered
    client(200, 8'd3, 1'b1);  // broadcast
    client(1997, 8'd4);  // oversize
    client(2100, 8'd4);
    client(300, 8'd6, 1'b0, 1'b1);  // client error
    client(10, 8'd6, 1'b0, 1'b1);
    client(300, 8'd8, 1'b0, 1'b0, 3);  // underrun
    client(300, 8'd8, 1'b0, 1'b0, 1);
    client(64, 8'd10);
    wait_idle(20000);

    // MPCP frames among client frames
    send_register(8'd5, REG_FLAG_REGISTER);
    send_gate(8'd2, 1'b0, 4, FAR);
    send_gate(8'd0, 1'b1, 1, FAR);
    send_gate(8'd4, 1'b0, 2, 0);  // late
    send_gate(8'd3, 1'b0, 1, FAR);  // not active
    send_gate(8'd1, 1'b0, 3, FAR);  // registering
    send_register(8'd7, REG_FLAG_DEREGISTER);
    for (int i = 0; i < 6; i++) client(rand_range(60, 300), registered_link());
    wait_idle(20000);

    // GATEs whose first grant lands around the lead, one at a time on an idle line
    for (int ahead = LEAD - 4; ahead < LEAD + 16; ahead++) begin
      repeat (2) begin
        repeat (rand_range(0, 4)) @(posedge clk);
        send_gate(registered_link(), 1'b0, 1, ahead);
        wait_idle(2000);
      end
    end
    if (gates_sent_at_boundary == 0 || gates_late_at_boundary == 0)
      fail("the GATE lead boundary was not reached from both sides");

    // Throughput with back-to-back random frames
    measuring = 1'b1;
    for (int i = 0; i < THROUGHPUT_FRAMES; i++) client(rand_range(60, 1996), registered_link());
    wait_idle(200000);
    measuring = 1'b0;

    // Mixed traffic with idle stretches, errors and MPCP frames
    for (int i = 0; i < MIXED_FRAMES; i++) begin
      int pick;
      pick = rand_range(0, 99);
      if (pick < 5) send_register(llid_t'(rand_range(0, 255)), REG_FLAG_REGISTER);
      else if (pick < 15) send_gate(registered_link(), 1'b0, rand_range(1, 4), FAR);
      if (pick % 7 == 0) begin
        while (beat_queue.size() > 0) @(posedge clk);
        repeat (rand_range(1, 40)) @(posedge clk);
      end
      if (pick < 3) client(rand_range(60, 500), registered_link(), 1'b0, 1'b1);
      else if (pick < 5)
        client(rand_range(60, 500), registered_link(), 1'b0, 1'b0, rand_range(1, 3));
      else client(rand_range(1, 1996), registered_link());
    end
    wait_idle(200000);
    repeat (50) @(posedge clk);

    // RESULTS
    for (int e = 0; e <= EV_DS_REG_SENT; e++) begin
      if (seen_count[e] != expect_count[e])
        fail($sformatf(
             "event %0d counted %0d times, expected %0d", e, seen_count[e], expect_count[e]));
    end
    if (gate_outcome.size() != 0) fail("GATE outcomes missing");

    begin
      longint bytes;
      real ideal;
      real measured;
      bytes = 0;
      for (int i = 0; i + 1 < sop_lengths.size(); i++) bytes += sop_lengths[i] + 20;
      ideal = real'(bytes) / (real'(LINE_BYTES) * real'(CW_DATA) / real'(CW_DATA + CW_PAR));
      measured = real'(sop_cycles[$] - sop_cycles[0]);
      $display("throughput: %0d frames, %0.1f cycles against an exact bound of %0.1f, %0.5f",
               sop_lengths.size(), measured, ideal, ideal / measured);
      if (ideal / measured < THROUGHPUT_TARGET) fail("throughput below 99.9% of the bound");
    end
    begin
      longint total;
      total = 0;
      foreach (gaps[i]) total += gaps[i];
      $display("back-to-back gaps: %0d, mean %0.4f bytes; displaced blocks at most %0d",
               gaps.size(), real'(total) / real'(gaps.size()), pcs_max_deficit);
      if (gaps.size() < THROUGHPUT_FRAMES - 1 || real'(total) / real'(gaps.size()) > 12.05
          || real'(total) / real'(gaps.size()) < 11.95)
        fail("back-to-back gaps do not average 12 bytes");
    end

    if (errors == 0) $display("PASS ds_mac_smoke");
    else $display("FAIL ds_mac_smoke: %0d errors", errors);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "ds_mac_smoke failed");
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "ds_mac_smoke: time-out");
  end

endmodule
