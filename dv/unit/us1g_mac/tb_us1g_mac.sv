module tb_us1g_mac;
  import bat_pkg::*;
  import bat_us1g_pkg::*;

  // Cycle relations of the unit notes
  localparam int FIRST_BEAT_DELAY = 2;  // first beat of a frame after its commit

  class exp_frame;
    int ident;
    int cycle;  // outcome cycle
    int reasons[$];
    int llid;
    bit disc;
    bit marked;
    logic [7:0] data[$];
    bit has_msg;
    int kind;
    logic [47:0] mac;
    int rtt;
    int flags;
    int pending;
    int port;
    logic [31:0] report;
    int offset;  // UI of the start past its TQ
    int commit;  // cycle in which it is committed, once its outcome is seen
  endclass

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  us1g_fec_byte_t [1:0] byte_in;
  us1g_ctx_t ctx_in;
  us1g_out_t out1g;
  logic msg_valid;
  mpcp_msg_t msg;
  us1g_beat_t beat;
  logic beat_valid;
  logic beat_ready;
  logic frame_held;

  bat_us1g_mac u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_byte           (byte_in),
      .i_ctx            (ctx_in),
      .o_out1g          (out1g),
      .o_msg1g_valid    (msg_valid),
      .o_msg1g          (msg),
      .o_us1g_beat      (beat),
      .o_us1g_beat_valid(beat_valid),
      .i_us1g_beat_ready(beat_ready),
      .o_us1g_frame     (frame_held)
  );

  always #5 clk = ~clk;

  // TEST STATE
  string data_dir;
  string mode;
  int stim_cycles;
  int errors;
  int cycle;
  bit stim_done;

  exp_frame outcomes[$];  // frames with an outcome, in order
  exp_frame delivery[$];  // frames committed and not wholly taken
  int frames_total;
  int frames_cut;
  int next_out;
  logic [7:0] partial[$];
  int committed;  // frames committed and not wholly taken, as of this cycle
  int commit_next;  // commits that show from the next cycle
  int last_take;  // cycle of the latest beat taken, -1 for none
  bit first_beat;  // the head frame's first beat is still to come
  bit held_r;
  us1g_beat_t beat_r;
  bit reset_r;
  bit started;  // outputs are known from the cycle after the first reset

  int seen[7];
  int ambiguous;
  int messages;
  int rounded[20];  // messages checked by UI of the start past its TQ
  int delivered;
  int beats_taken;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // EXPECTATIONS
  task automatic load_expect();
    int fd;
    string line;
    string word;
    string rest;
    int ident;
    exp_frame f;
    exp_frame by_ident[int];
    fd = $fopen({data_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expect.txt", data_dir);
    while ($fgets(
        line, fd
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", word));
      if (word == "mode") begin
        void'($sscanf(line, "mode %s", mode));
      end else if (word == "cycles") begin
        void'($sscanf(line, "cycles %d", stim_cycles));
      end else if (word == "frame") begin
        string second;
        string reasons;
        string hex;
        int count;
        frames_total++;
        void'($sscanf(line, "frame %d %s", ident, second));
        if (second == "none") begin
          frames_cut++;
          continue;
        end
        f = new();
        f.ident = ident;
        if ($sscanf(
                line,
                "frame %d %d %s %d %d %d %d %s",
                ident,
                f.cycle,
                reasons,
                f.llid,
                f.disc,
                f.marked,
                count,
                hex
            ) != 8) begin
          $fatal(1, "bad frame line: %s", line);
        end
        begin
          int value;
          value = 0;
          for (int i = 0; i < reasons.len(); i++) begin
            if (reasons[i] == ",") begin
              f.reasons.push_back(value);
              value = 0;
            end else begin
              value = value * 10 + (reasons[i] - "0");
            end
          end
          f.reasons.push_back(value);
        end
        if (hex.len() != 2 * count)
          $fatal(1, "frame %0d: %0d hex digits for %0d bytes", ident, hex.len(), count);
        for (int i = 0; i < count; i++) f.data.push_back(8'(hex.substr(2 * i, 2 * i + 1).atohex()));
        outcomes.push_back(f);
        by_ident[ident] = f;
      end else if (word == "msg") begin
        string mac_text;
        if ($sscanf(line, "msg %d", ident) != 1 || !by_ident.exists(ident))
          $fatal(1, "bad msg line: %s", line);
        f = by_ident[ident];
        f.has_msg = 1'b1;
        if ($sscanf(
                line,
                "msg %d %d %s %d %d %d %d %d %d",
                ident,
                f.kind,
                mac_text,
                f.rtt,
                f.flags,
                f.pending,
                f.port,
                f.report,
                f.offset
            ) != 9 || f.offset < 0 || f.offset > 19) begin
          $fatal(1, "bad msg line: %s", line);
        end
        void'($sscanf(mac_text, "%h", f.mac));
      end
    end
    $fclose(fd);
    if (mode == "") $fatal(1, "%s/expect.txt has no mode line", data_dir);
  endtask

  // STIMULUS
  initial begin
    int fd;
    string line;
    int r;
    int ready;
    logic [11:0] slot0;
    logic [11:0] slot1;
    logic [7:0] llid;
    int disc;
    logic [31:0] tq;
    int fifth;
    int ui;

    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "+data_dir= is required");
    load_expect();
    fd = $fopen({data_dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stim.txt", data_dir);
    byte_in = '0;
    ctx_in = '0;
    beat_ready = 1'b0;

    while ($fgets(
        line, fd
    )) begin
      if (line[0] == "#") continue;
      if ($sscanf(
              line, "%d %d %h %h %h %d %h %d %d", r, ready, slot0, slot1, llid, disc, tq, fifth, ui
          ) != 9) begin
        $fatal(1, "bad stimulus line: %s", line);
      end
      rst_n = r[0];
      beat_ready = ready[0];
      // Fields of an empty slot are undefined
      byte_in[0] = slot0[11] ? slot0 : {1'b0, 11'bx};
      byte_in[1] = slot1[11] ? slot1 : {1'b0, 11'bx};
      if (slot0[11]) begin
        ctx_in.llid  = llid;
        ctx_in.disc  = disc[0];
        ctx_in.start = '{tq: tq, fifth: 3'(fifth), ui: 2'(ui)};
        ctx_in.fec   = 1'b0;
      end else begin
        ctx_in = 'x;  // only read with a first byte
      end
      @(posedge clk);
      #1;
    end
    $fclose(fd);
    stim_done = 1'b1;
  end

  // CHECKS
  always @(posedge clk) begin
    if (started) check_cycle();
    else reset_r = 1'b1;
    started |= !rst_n;
    cycle++;
  end

  task automatic check_cycle();
    bit outcome_mpcp;
    outcome_mpcp = 1'b0;

    // Outcome and message
    if (out1g.valid) begin
      if (next_out >= outcomes.size()) begin
        fail($sformatf("outcome %0d with no frame expected", out1g.reason));
      end else begin
        exp_frame f;
        bit allowed;
        f = outcomes[next_out];
        next_out++;
        allowed = 1'b0;
        foreach (f.reasons[i]) allowed |= f.reasons[i] == int'(out1g.reason);
        if (f.cycle != cycle)
          fail($sformatf("frame %0d outcome in cycle %0d, expected %0d", f.ident, cycle, f.cycle));
        if (!allowed)
          fail($sformatf(
               "frame %0d outcome %0d, expected one of %p", f.ident, out1g.reason, f.reasons));
        if (out1g.llid != 8'(f.llid) || out1g.disc != f.disc || out1g.marked != f.marked) begin
          fail($sformatf(
               "frame %0d outcome context %0d/%0d/%0d, expected %0d/%0d/%0d",
               f.ident,
               out1g.llid,
               out1g.disc,
               out1g.marked,
               f.llid,
               f.disc,
               f.marked
               ));
        end
        if (allowed) seen[out1g.reason]++;
        if (f.reasons.size() > 1) ambiguous++;
        if (out1g.reason == OUT1G_CLIENT) begin
          f.commit = cycle + 1;
          delivery.push_back(f);
          commit_next++;
        end
        if (out1g.reason == OUT1G_MPCP) begin
          outcome_mpcp = 1'b1;
          if (!f.has_msg)
            fail($sformatf("frame %0d passed as a message with none expected", f.ident));
          else if (msg_valid) begin
            messages++;
            rounded[f.offset]++;
            if (int'(msg.kind) != f.kind || msg.llid != 8'(f.llid) || msg.disc != f.disc || msg.mac != f.mac
                || int'(msg.rtt) != f.rtt || int'(msg.flags) != f.flags || int'(msg.pending) != f.pending
                || int'(msg.port) != f.port || msg.report != f.report || !msg.rate_1g) begin
              fail($sformatf(
                   "frame %0d message %0d llid %0d disc %0d mac %h rtt %0d flags %0d pending %0d port %0d report %0d rate %0d, expected %0d %0d %0d %h %0d %0d %0d %0d %0d 1",
                   f.ident,
                   msg.kind,
                   msg.llid,
                   msg.disc,
                   msg.mac,
                   msg.rtt,
                   msg.flags,
                   msg.pending,
                   msg.port,
                   msg.report,
                   msg.rate_1g,
                   f.kind,
                   f.llid,
                   f.disc,
                   f.mac,
                   f.rtt,
                   f.flags,
                   f.pending,
                   f.port,
                   f.report
                   ));
            end
          end
        end
      end
    end
    if (next_out < outcomes.size() && outcomes[next_out].cycle <= cycle && !out1g.valid) begin
      fail($sformatf(
           "frame %0d: no outcome in cycle %0d", outcomes[next_out].ident, outcomes[next_out].cycle
           ));
      next_out++;
    end
    if (msg_valid != outcome_mpcp)
      fail($sformatf("message valid %0d with an MPCP outcome %0d", msg_valid, outcome_mpcp));

    // Committed frames
    if (frame_held !== (committed != 0)) begin
      fail($sformatf(
           "o_us1g_frame %0d with %0d committed frames not wholly taken", frame_held, committed));
    end
    if (beat_valid && !frame_held) fail("beat offered with o_us1g_frame low");
    if (!reset_r && held_r && !(beat_valid && beat == beat_r))
      fail("offered beat withdrawn or changed before it was taken");

    // Latest cycle for the next beat
    if (delivery.size() != 0 && delivery[0].commit <= cycle) begin
      int due;
      due = first_beat ? delivery[0].commit + FIRST_BEAT_DELAY : 0;
      if (last_take >= 0 && last_take + 1 > due) due = last_take + 1;
      if (cycle >= due && !beat_valid)
        fail($sformatf("frame %0d: no beat offered by cycle %0d", delivery[0].ident, due));
    end

    // Beats taken
    if (rst_n && beat_valid && beat_ready) begin
      if (delivery.size() == 0 || delivery[0].commit > cycle) begin
        fail("beat taken with no committed frame expected");
      end else begin
        exp_frame f;
        int count;
        f = delivery[0];
        first_beat = 1'b0;
        last_take = cycle;
        beats_taken++;
        count = 0;
        while (count < 16 && beat.keep[count]) count++;
        if (beat.keep != 16'((17'd1 << count) - 1) || count == 0)
          fail($sformatf("keep %h is not a run from bit 0", beat.keep));
        if (!beat.last && count != 16)
          fail($sformatf("keep %h on a beat before the last", beat.keep));
        if (beat.link != 8'(f.llid) || beat.disc != f.disc) begin
          fail($sformatf("frame %0d beat of link %0d disc %0d", f.ident, beat.link, beat.disc));
        end
        if (!beat.last && beat.err) fail("err on a beat before the last");
        for (int i = 0; i < count; i++) partial.push_back(beat.data[8*i+:8]);
        if (beat.last) begin
          if (partial.size() != f.data.size()) begin
            fail($sformatf(
                 "frame %0d delivered %0d bytes, expected %0d",
                 f.ident,
                 partial.size(),
                 f.data.size()
                 ));
          end else begin
            foreach (partial[i]) begin
              if (partial[i] != f.data[i]) begin
                fail($sformatf(
                     "frame %0d byte %0d is %h, expected %h", f.ident, i, partial[i], f.data[i]));
                break;
              end
            end
          end
          if (beat.err != f.marked)
            fail($sformatf("frame %0d err %0d, expected %0d", f.ident, beat.err, f.marked));
          partial = {};
          void'(delivery.pop_front());
          first_beat = 1'b1;
          committed--;
          delivered++;
        end
      end
    end

    committed += commit_next;
    commit_next = 0;
    held_r = beat_valid && !beat_ready;
    beat_r = beat;
    reset_r = !rst_n;

    // Reset empties the FIFO and ends the frame the client is taking
    if (!rst_n) begin
      delivery = {};
      partial = {};
      committed = 0;
      commit_next = 0;
      last_take = -1;
      first_beat = 1'b1;
    end
  endtask

  // END
  initial begin
    last_take  = -1;
    first_beat = 1'b1;
    wait (stim_done);
    if (next_out != outcomes.size())
      fail($sformatf("%0d frames without an outcome", outcomes.size() - next_out));
    if (delivery.size() != 0)
      fail($sformatf("%0d committed frames never delivered", delivery.size()));
    if (partial.size() != 0) fail("a frame left half delivered");
    if (messages != seen[OUT1G_MPCP]) fail("an MPCP outcome without its message");

    // Mode coverage
    if (mode == "mpcp") begin
      for (int offset = 9; offset <= 11; offset++) begin
        if (rounded[offset] == 0)
          fail($sformatf("no RTT checked with the start %0d UI past a TQ", offset));
      end
    end
    if (mode == "overflow") begin
      if (ambiguous != 0) fail($sformatf("%0d frames with an open outcome", ambiguous));
      if (seen[OUT1G_OVERFLOW] == 0 || seen[OUT1G_MPCP] == 0 || seen[OUT1G_MPCP_DROP] == 0)
        fail("no overflow, MPCP message or MPCP drop seen");
    end

    $display("RESULT: mode %s, %0d cycles, %0d frames, %0d cut by reset", mode, cycle,
             frames_total, frames_cut);
    $display(
        "RESULT: outcomes client %0d, mpcp %0d, crc8 %0d, llid %0d, fcs %0d, mpcp drop %0d, overflow %0d",
        seen[OUT1G_CLIENT], seen[OUT1G_MPCP], seen[OUT1G_CRC8], seen[OUT1G_LLID], seen[OUT1G_FCS],
        seen[OUT1G_MPCP_DROP], seen[OUT1G_OVERFLOW]);
    $display("RESULT: %0d frames near the FIFO limit either fitted or overflowed", ambiguous);
    $display("RESULT: %0d messages checked, %0d frames delivered in %0d beats", messages,
             delivered, beats_taken);
    $display("RESULT: RTT checked with the start 9, 10 and 11 UI past a TQ: %0d, %0d, %0d",
             rounded[9], rounded[10], rounded[11]);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tb_us1g_mac failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
