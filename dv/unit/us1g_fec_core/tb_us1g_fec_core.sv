module tb_us1g_fec_core;
  import bat_pkg::*;
  import bat_us1g_fec_pkg::*;

  localparam int TAG_W = 11;
  localparam int RESET_CYCLES = 5;
  localparam int DRAIN_CYCLES = 400;
  localparam int LATENCY_MAX = 99;  // last byte to record with an empty queue, as the unit notes budget

  typedef enum int {
    FULL   = 0,
    LINE   = 1,
    RANDOM = 2
  } cadence_e;

  typedef struct {
    int         id;
    int         k;
    int         errors;
    int         gap;
    cadence_e   cadence;
    int         reset_at;
    int         reset_cycles;
    int         abort_after;  // check bytes before an abort, 0 for a whole run
    int         first_byte;  // index into block_bytes
    us1g_corr_t corr;
  } block_t;

  typedef struct {
    int id;
    int last_cycle;  // cycle of its last byte
  } pending_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] in_valid;
  logic [1:0][7:0] in_data;
  logic in_start;
  logic in_last;
  logic [US1G_LEN_W-1:0] in_length;
  logic [TAG_W-1:0] in_tag;
  logic in_abort;
  logic out_valid;
  us1g_corr_t out_corr;
  logic [TAG_W-1:0] out_tag;
  logic store_ready;
  logic [$clog2(US1G_CW_QUEUE + 1)-1:0] queue_level;

  bat_us1g_fec_dec #(
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (in_valid),
      .i_data       (in_data),
      .i_start      (in_start),
      .i_last       (in_last),
      .i_length     (in_length),
      .i_tag        (in_tag),
      .i_abort      (in_abort),
      .o_valid      (out_valid),
      .o_corr       (out_corr),
      .o_tag        (out_tag),
      .i_ready      (store_ready),
      .o_queue_level(queue_level)
  );

  always #5 clk = ~clk;

  // TEST STATE
  string data_dir;
  string mode;
  block_t blocks[$];
  logic [7:0] block_bytes[$];
  pending_t pending[$];
  int cycle;
  int errors;
  bit quiet;
  bit stim_done;
  bit idle_check;
  int checked;
  int verdicts[4];
  int symbols;
  int heavy_checked;
  int heavy_passed;
  int dropped;
  int aborted;
  int stall_cycles;
  int latency_max;
  int kes_cycles_max;
  int chien_cycles_max;
  int level_max;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, text);
  endfunction

  // BLOCKS
  // Offset and value pairs follow the verdict and count of an X line
  function automatic int pairs_start(string line);
    int spaces = 0;
    for (int i = 0; i < line.len(); i++) begin
      if (line.getc(i) == " ") spaces++;
      if (spaces == 3) return i + 1;
    end
    return line.len();
  endfunction

  // Fields are scanned into locals first, because Verilator cannot scan into struct members.
  function automatic void load_blocks();
    int fd;
    string line;
    string text;
    block_t b;
    int id;
    int k;
    int count;
    int symbol_errors;
    int gap;
    int cadence;
    int reset_at;
    int reset_cycles;
    int abort_after;
    int verdict;
    int offset;
    int value;
    int pos;
    logic [7:0] byte_value;

    fd = $fopen({data_dir, "/blocks.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/blocks.txt", data_dir);
    while ($fgets(line, fd) > 0) begin
      case (line.getc(0))
        "M": void'($sscanf(line, "M %s", mode));
        "B": begin
          void'($sscanf(line, "B %d %d %d %d %d %d %d %d", id, k, symbol_errors, gap, cadence, reset_at,
                        reset_cycles, abort_after));
          b.id = id;
          b.k = k;
          b.errors = symbol_errors;
          b.gap = gap;
          b.cadence = cadence_e'(cadence);
          b.reset_at = reset_at;
          b.reset_cycles = reset_cycles;
          b.abort_after = abort_after;
          b.first_byte = block_bytes.size();
          b.corr = '0;
        end
        "D": begin
          void'($sscanf(line, "D %s", text));
          if (text.len() != 2 * US1G_RS_PAR) $fatal(1, "block %0d: %0d hex digits", b.id, text.len());
          for (int i = 0; i < US1G_RS_PAR; i++) begin
            byte_value = 8'(text.substr(2 * i, 2 * i + 1).atohex());
            block_bytes.push_back(byte_value);
          end
        end
        "X": begin
          void'($sscanf(line, "X %d %d", verdict, count));
          b.corr.verdict = us1g_verdict_e'(verdict);
          b.corr.count = 4'(count);
          pos = pairs_start(line);
          for (int i = 0; i < count; i++) begin
            offset = line.substr(pos, pos + 1).atohex();
            pos += 3;
            value = line.substr(pos, pos + 1).atohex();
            pos += 3;
            b.corr.position[i] = US1G_LEN_W'(offset);
            b.corr.value[i] = 8'(value);
          end
          blocks.push_back(b);
        end
        default: ;
      endcase
    end
    $fclose(fd);
    $display("tb_us1g_fec_core: %s, %0d blocks", mode, blocks.size());
  endfunction

  // STIMULUS
  int block_index;
  int byte_index;  // next byte of the block
  int gap_left;
  int block_cycle;  // cycles since the block's first byte
  int reset_left;
  int phase;
  bit started;

  function automatic logic [1:0] cadence_mask(cadence_e cadence, int left);
    logic [1:0] mask;
    case (cadence)
      LINE: mask = (phase % 5) inside {2, 4} ? 2'b01 : 2'b11;  // 8 bytes in 5 cycles
      RANDOM: mask = 2'($urandom_range(0, 3));
      default: mask = 2'b11;
    endcase
    if (left == 1 && mask == 2'b11) mask = 2'b01;
    return mask;
  endfunction

  task automatic drive_idle();
    in_valid <= '0;
    in_start <= 1'b0;
    in_last  <= 1'b0;
    in_data  <= '0;
    in_tag   <= '0;
    in_length <= '0;
    in_abort <= 1'b0;
  endtask

  task automatic drive();
    block_t b;
    int size;
    int left;
    logic [1:0] mask;

    if (reset_left > 0) begin
      reset_left--;
      rst_n <= 1'b0;
      drive_idle();
      return;
    end
    rst_n <= 1'b1;

    if (block_index >= blocks.size()) begin
      stim_done = 1'b1;
      drive_idle();
      return;
    end
    b = blocks[block_index];
    size = b.abort_after > 0 ? b.abort_after : US1G_RS_PAR;

    // A reset ends the block and everything in flight. The next block starts
    // in the first cycle after it.
    if (started && b.reset_at >= 0 && block_cycle >= b.reset_at) begin
      reset_left = b.reset_cycles - 1;
      rst_n <= 1'b0;
      drive_idle();
      next_block(0);
      return;
    end

    if (!started && gap_left > 0) begin
      gap_left--;
      drive_idle();
      return;
    end

    // An aborted run ends with i_abort in a cycle of its own, and the next
    // run starts in the cycle after
    if (started && b.abort_after > 0 && byte_index == size) begin
      drive_idle();
      in_abort <= 1'b1;
      aborted++;
      next_block(1);
      return;
    end

    if (started && byte_index == size) begin
      block_cycle++;
      drive_idle();
      return;
    end

    if (!started) begin
      started = 1'b1;
      block_cycle = 0;
      phase = 0;
    end
    left = size - byte_index;
    mask = cadence_mask(b.cadence, left);
    phase++;
    block_cycle++;
    if (mask == 2'b00) begin
      drive_idle();
      return;
    end

    in_abort <= 1'b0;
    in_start <= byte_index == 0;
    in_tag <= TAG_W'(b.id);
    in_length <= US1G_LEN_W'(b.k);
    in_valid <= mask;
    in_data <= '0;
    for (int s = 0; s < 2; s++) begin
      if (mask[s]) begin
        in_data[s] <= block_bytes[b.first_byte+byte_index];
        byte_index++;
      end
    end
    in_last <= byte_index == size && b.abort_after == 0;
    if (byte_index == size && b.abort_after == 0) begin
      pending.push_back('{id: b.id, last_cycle: cycle});
      if (b.reset_at < 0 || b.reset_at < block_cycle) next_block(1);
    end
  endtask

  function automatic void next_block(int keep_gap);
    block_index++;
    byte_index = 0;
    started = 1'b0;
    gap_left = (keep_gap != 0 && block_index < blocks.size()) ? blocks[block_index].gap : 0;
  endfunction

  // OUTPUT CHECKS
  function automatic string show(us1g_corr_t corr);
    string text;
    text = $sformatf("%s count %0d", corr.verdict.name(), corr.count);
    for (int i = 0; i < US1G_RS_T; i++) text = {text, $sformatf(" %02x:%02x", corr.position[i], corr.value[i])};
    return text;
  endfunction

  function automatic void check_record();
    pending_t p;
    block_t b;
    int latency;

    if ($isunknown(out_valid)) begin
      fail("o_valid is unknown");
      return;
    end
    if (!out_valid) return;
    if (!store_ready) fail("record handed over while the store is full");
    if (pending.size() == 0) begin
      fail($sformatf("record for tag %0d with no complete block waiting", out_tag));
      return;
    end
    p = pending.pop_front();
    b = blocks[p.id];
    latency = cycle - p.last_cycle;
    if (latency > latency_max) latency_max = latency;
    if (idle_check && latency > LATENCY_MAX)
      fail($sformatf("block %0d: record %0d cycles after its last byte, over %0d", b.id, latency, LATENCY_MAX));
    if (out_tag !== TAG_W'(b.id)) fail($sformatf("block %0d: tag %0d", b.id, out_tag));
    if (out_corr !== b.corr)
      fail($sformatf("block %0d (k %0d, %0d errors): record %s, expected %s", b.id, b.k, b.errors, show(out_corr),
                     show(b.corr)));
    checked++;
    verdicts[out_corr.verdict]++;
    symbols += int'(out_corr.count);
    if (b.errors > US1G_RS_T) begin
      heavy_checked++;
      if (out_corr.verdict != US1G_CW_FAIL) heavy_passed++;
    end
  endfunction

  function automatic void check_quiet();
    if (out_valid !== 1'b0) fail("o_valid in reset");
  endfunction

  // STAGE TIMES
  int kes_start;
  int chien_start;
  bit kes_open;
  bit chien_open;

  always @(posedge clk) begin
    if (!rst_n || quiet) begin
      kes_open   = 1'b0;
      chien_open = 1'b0;
    end else begin
      if (u_dut.kes_valid && kes_open) begin
        kes_open = 1'b0;
        if (cycle - kes_start > kes_cycles_max) kes_cycles_max = cycle - kes_start;
      end
      if (out_valid && chien_open) begin
        chien_open = 1'b0;
        if (cycle - chien_start > chien_cycles_max) chien_cycles_max = cycle - chien_start;
      end
      if (u_dut.queue_valid && u_dut.kes_ready) begin
        kes_open  = 1'b1;
        kes_start = cycle;
      end
      if (u_dut.kes_valid && u_dut.chien_ready) begin
        chien_open  = 1'b1;
        chien_start = cycle;
      end
      if (int'(queue_level) > level_max) level_max = int'(queue_level);
    end
  end

  // Each stage takes its codeword in the cycle it is offered
  a_queue_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !idle_check) u_dut.queue_valid |-> u_dut.kes_ready)
  else $error("tb_us1g_fec_core: the key equation solver is busy when its next codeword comes");

  a_solution_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !idle_check) u_dut.kes_valid |-> u_dut.chien_ready)
  else $error("tb_us1g_fec_core: the Chien search is busy when its next codeword comes");

  // CORRECTION STORE
  // In the correct and abort runs the store is now and then full, so that
  // stage 2 must hold its record and stage 1 behind it.
  always @(posedge clk) begin
    if (mode == "correct" || mode == "abort") store_ready <= $urandom_range(0, 7) != 0;
    else store_ready <= 1'b1;
    if (!store_ready) stall_cycles++;
  end

  // CLOCK
  // A reset takes effect at the end of its cycle, so the outputs go quiet from the next one.
  always @(posedge clk) begin
    if (cycle > 400 * blocks.size() + DRAIN_CYCLES + 100) $fatal(1, "watchdog: the run did not end");
    if (cycle >= 0) begin
      if (quiet) check_quiet();
      else check_record();
      if (!rst_n && !quiet) begin
        dropped += pending.size();
        pending.delete();
      end
      quiet = !rst_n;
    end
    cycle++;
    if (cycle >= 0) drive();
  end

  // REPORT
  initial begin
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "+data_dir= is required");
    load_blocks();
    idle_check = mode == "backtoback";
    cycle = -RESET_CYCLES - 1;
    drive_idle();
    store_ready = 1'b1;
    block_index = 0;
    gap_left = blocks.size() > 0 ? blocks[0].gap : 0;

    wait (stim_done);
    repeat (DRAIN_CYCLES) @(posedge clk);

    if (pending.size() > 0) fail($sformatf("%0d blocks never got a record, first %0d", pending.size(), pending[0].id));
    $display("RESULT: blocks checked %0d: no error %0d, corrected %0d, failed %0d, symbols corrected %0d", checked,
             verdicts[US1G_CW_OK], verdicts[US1G_CW_CORR], verdicts[US1G_CW_FAIL], symbols);
    $display("RESULT: blocks lost to resets %0d, runs aborted %0d, cycles with the store full %0d", dropped, aborted,
             stall_cycles);
    $display("RESULT: blocks beyond 8 errors %0d, decoded to another codeword %0d, each as galois decided",
             heavy_checked, heavy_passed);
    $display("RESULT: stage cycles key equation %0d, Chien and Forney %0d, last byte to record %0d", kes_cycles_max,
             chien_cycles_max, latency_max);
    $display("RESULT: codeword queue high-water mark %0d", level_max);
    $display("tb_us1g_fec_core: %0d errors", errors);
    if (errors > 0) $error("tb_us1g_fec_core: FAILED");
    $finish;
  end

endmodule
