// DISCOVERY HOLD AND PERIOD AT EXTREME REGISTER VALUES

localparam longint TIMEOUT_CEILING = 134_201_344;  // 2^27 - 2^14, the largest timeout that discovery applies
localparam longint HOLD_EXTRA_TQ = 6400;
localparam longint SWEEP_CYCLES = 256;

// The hold may end up to 2 TQ early or 4 TQ late against the bench's count,
// which covers the fifths of localTime, the registered hold and the read
// that samples it a cycle after its setup.
localparam longint HOLD_EARLY_TQ = 2;
localparam longint HOLD_LATE_TQ = 4;

// The first discovery window after the hold is placed GATE_LEAD plus 200 TQ
// after its request. The bench allows 45 TQ more for the request to reach
// placement.
localparam longint DISC_FIRST_LEAD_TQ = 825;
localparam longint DISC_FIRST_SLACK_TQ = 45;

longint hold_sweep_end_tq;  // TQ count in the first cycle after the sweep

// Hold observations of the last watch_hold
longint hold_first_clear;  // setup TQ of the first read with DISC_HOLD clear, or -1
longint hold_last_set;  // setup TQ of the last read with DISC_HOLD set, or -1
int     hold_relapses;  // reads with DISC_HOLD set after one found it clear
int     hold_reads;

// TQ count of the bench, unwrapped, for the hold tests that never pass 2^32
function automatic longint tq_now();
  return longint'(local_tq());
endfunction

// Reset, with ONU_TIMEOUT written inside the 256-cycle sweep
task automatic reset_with_timeout(logic [31:0] onu_timeout);
  pma.mpcp_cut_allowed = 1'b1;
  sb.ds_cut_allowed = 1'b1;
  rst_n <= 1'b0;
  presetn <= 1'b0;
  mib.clear();
  pma.links_reset();
  wait_cycles(8);
  rst_n <= 1'b1;
  presetn <= 1'b1;
  @(posedge clk);

  // The reset may cut a GATE, and the transmitter then restarts its
  // scrambler and codewords, so the line receiver starts afresh as it does
  // at power-up. It sees its first word at the next edge either way.
  @(negedge clk);
  bm_dpi_ds_reset();
  sb.ds_flush();
  pma.mpcp_cut_allowed = 1'b0;
  sb.ds_cut_allowed = 1'b0;

  apb.write(A_ONU_TIMEOUT, onu_timeout);
  check(cycle - time_origin < SWEEP_CYCLES,
        $sformatf("ONU_TIMEOUT write completed in cycle %0d, after the sweep", cycle - time_origin));
  wait_sweep();
  hold_sweep_end_tq = SWEEP_CYCLES * 4 / 5;
endtask

function automatic longint hold_end_tq(logic [31:0] onu_timeout);
  longint applied = longint'({32'd0, onu_timeout});
  if (applied > TIMEOUT_CEILING) applied = TIMEOUT_CEILING;
  return hold_sweep_end_tq + applied + HOLD_EXTRA_TQ;
endfunction

// Reads STATUS back to back until the TQ count reaches stop_tq
task automatic watch_hold(longint stop_tq);
  logic [31:0] status;
  longint setup_tq;
  hold_first_clear = -1;
  hold_last_set = -1;
  hold_relapses = 0;
  hold_reads = 0;
  while (tq_now() < stop_tq) begin
    setup_tq = tq_now();
    apb.read(A_STATUS, status);
    hold_reads++;
    if (status[STATUS_DISC_HOLD]) begin
      hold_last_set = setup_tq;
      if (hold_first_clear >= 0) hold_relapses++;
    end else if (hold_first_clear < 0) begin
      hold_first_clear = setup_tq;
    end
  end
endtask

// Checks the last watch against a hold that ends at end_tq. A watch that
// stopped before end_tq only needs DISC_HOLD set throughout.
task automatic check_hold_end(string label, longint end_tq, longint stop_tq);
  check(hold_reads > 0, $sformatf("%s: STATUS never read", label));
  check(hold_relapses == 0, $sformatf("%s: DISC_HOLD set again in %0d reads after it cleared", label, hold_relapses));
  if (stop_tq <= end_tq - HOLD_EARLY_TQ) begin
    check(hold_first_clear < 0,
          $sformatf("%s: DISC_HOLD clear at TQ %0d, %0d TQ after the sweep, expected set until %0d TQ after it",
                    label, hold_first_clear, hold_first_clear - hold_sweep_end_tq, end_tq - hold_sweep_end_tq));
    return;
  end
  check(hold_first_clear >= end_tq - HOLD_EARLY_TQ,
        $sformatf("%s: DISC_HOLD clear at TQ %0d, %0d TQ after the sweep, expected %0d", label, hold_first_clear,
                  hold_first_clear - hold_sweep_end_tq, end_tq - hold_sweep_end_tq));
  check(hold_last_set < end_tq + HOLD_LATE_TQ && hold_first_clear >= 0,
        $sformatf("%s: DISC_HOLD still set at TQ %0d, %0d TQ after the sweep, expected clear from %0d", label,
                  hold_last_set, hold_last_set - hold_sweep_end_tq, end_tq - hold_sweep_end_tq));
endtask

// Checks that the first discovery GATE since log entry first is placed just
// after discovery opened at end_tq
task automatic check_first_window(string label, int first, longint end_tq);
  longint offset;
  if (pma.disc_log.size() <= first) begin
    check(1'b0, $sformatf("%s: no discovery GATE after the hold", label));
    return;
  end
  offset = longint'(pma.disc_log[first].start) - end_tq;
  check(longint'(pma.disc_log[first].ts) >= end_tq - HOLD_EARLY_TQ,
        $sformatf("%s: first discovery GATE stamped %0d TQ before discovery opened", label,
                  end_tq - longint'(pma.disc_log[first].ts)));
  check(offset >= DISC_FIRST_LEAD_TQ - HOLD_EARLY_TQ && offset <= DISC_FIRST_LEAD_TQ + DISC_FIRST_SLACK_TQ,
        $sformatf("%s: first discovery window starts %0d TQ after discovery opened, expected %0d to %0d", label, offset,
                  DISC_FIRST_LEAD_TQ - HOLD_EARLY_TQ, DISC_FIRST_LEAD_TQ + DISC_FIRST_SLACK_TQ));
  $display("RESULT: %s first_window_after_open_tq=%0d", label, offset);
endtask

// ONU_TIMEOUT written in the sweep, discovery enabled after it, and the hold
// watched for run_cycles. The run then jumps to just before the hold end,
// which checks the end itself and the first window after it.
task automatic hold_case(string label, logic [31:0] onu_timeout, int run_cycles);
  longint end_tq, stop_tq, jump_tq;
  int gates_before, first;
  reset_with_timeout(onu_timeout);
  end_tq = hold_end_tq(onu_timeout);
  gates_before = pma.gates_disc;
  first = pma.disc_log.size();
  apb.write(A_DISC_PERIOD, 32'd13_000);
  apb.write(A_CTRL, 32'h1);

  stop_tq = tq_now() + longint'(run_cycles) * 4 / 5;
  watch_hold(stop_tq);
  check_hold_end(label, end_tq, stop_tq);
  check(pma.gates_disc == gates_before,
        $sformatf("%s: %0d discovery GATEs during the hold, the first stamped %0d TQ after the sweep", label,
                  pma.gates_disc - gates_before,
                  pma.disc_log.size() > first ? longint'(pma.disc_log[first].ts) - hold_sweep_end_tq : -1));
  $display("RESULT: %s onu_timeout=0x%08h hold_end_after_sweep_tq=%0d reads=%0d first_clear_after_sweep_tq=%0d disc_gates=%0d",
           label, onu_timeout, end_tq - hold_sweep_end_tq, hold_reads,
           hold_first_clear < 0 ? -1 : hold_first_clear - hold_sweep_end_tq, pma.gates_disc - gates_before);
  if (pma.gates_disc != gates_before) return;

  jump_tq = (end_tq - 3000) & ~64'd3;
  preset_local_time(jump_tq[31:0]);
  stop_tq = end_tq + 1500;
  watch_hold(stop_tq);
  check_hold_end({label, " at its end"}, end_tq, stop_tq);
  check_first_window(label, first, end_tq);
  $display("RESULT: %s first_clear_after_sweep_tq=%0d expected=%0d", label,
           hold_first_clear < 0 ? -1 : hold_first_clear - hold_sweep_end_tq, end_tq - hold_sweep_end_tq);
endtask

task automatic test_disc_hold_max();
  int run_cycles = 100_000;
  void'($value$plusargs("hold_cycles=%d", run_cycles));
  set_limit(3 * (longint'(run_cycles) + 20_000));
  pma.log_grants = 1'b1;
  hold_case("timeout_2^32-6342", 32'hFFFF_E73A, run_cycles);
  hold_case("timeout_2^32-1", 32'hFFFF_FFFF, run_cycles);
  hold_case("timeout_ceiling+1", 32'(TIMEOUT_CEILING + 1), run_cycles);
endtask

// Exact end of a short hold, with ONU_TIMEOUT left alone, lowered during the
// hold to a later end, and lowered below the time already held
task automatic test_disc_hold_end();
  longint end_tq, stop_tq, lowered_tq;
  int first;
  set_limit(150_000);
  pma.log_grants = 1'b1;

  // Written in the sweep only
  reset_with_timeout(32'd20_000);
  end_tq = hold_end_tq(32'd20_000);
  first = pma.disc_log.size();
  apb.write(A_DISC_PERIOD, 32'd13_000);
  apb.write(A_CTRL, 32'h1);
  stop_tq = end_tq + 1500;
  watch_hold(stop_tq);
  check_hold_end("timeout_20000", end_tq, stop_tq);
  check_first_window("timeout_20000", first, end_tq);
  $display("RESULT: timeout_20000 first_clear_after_sweep_tq=%0d expected=%0d",
           hold_first_clear - hold_sweep_end_tq, end_tq - hold_sweep_end_tq);

  // Lowered to 5,000 TQ at 8,000 TQ after the sweep, so the hold ends at 11,400
  reset_with_timeout(32'd20_000);
  first = pma.disc_log.size();
  apb.write(A_DISC_PERIOD, 32'd13_000);
  apb.write(A_CTRL, 32'h1);
  watch_hold(hold_sweep_end_tq + 8000);
  check_hold_end("lowered_before_end", hold_end_tq(32'd20_000), hold_sweep_end_tq + 8000);
  apb.write(A_ONU_TIMEOUT, 32'd5000);
  end_tq = hold_end_tq(32'd5000);
  stop_tq = end_tq + 1500;
  watch_hold(stop_tq);
  check_hold_end("lowered_before_end", end_tq, stop_tq);
  check_first_window("lowered_before_end", first, end_tq);
  $display("RESULT: lowered_before_end first_clear_after_sweep_tq=%0d expected=%0d",
           hold_first_clear - hold_sweep_end_tq, end_tq - hold_sweep_end_tq);

  // Lowered to 1,000 TQ at 12,000 TQ after the sweep, past the new end of
  // 7,400 TQ, so the hold ends once the write has completed
  reset_with_timeout(32'd20_000);
  first = pma.disc_log.size();
  apb.write(A_DISC_PERIOD, 32'd13_000);
  apb.write(A_CTRL, 32'h1);
  watch_hold(hold_sweep_end_tq + 12_000);
  check_hold_end("lowered_past_end", hold_end_tq(32'd20_000), hold_sweep_end_tq + 12_000);
  apb.write(A_ONU_TIMEOUT, 32'd1000);
  lowered_tq = tq_now();
  stop_tq = lowered_tq + 1500;
  watch_hold(stop_tq);
  check_hold_end("lowered_past_end", lowered_tq, stop_tq);
  check_first_window("lowered_past_end", first, lowered_tq);
  $display("RESULT: lowered_past_end write_after_sweep_tq=%0d first_clear_after_sweep_tq=%0d",
           lowered_tq - hold_sweep_end_tq, hold_first_clear - hold_sweep_end_tq);
endtask

// One discovery window, then none for run_cycles, then the second one after
// exactly DISC_PERIOD, reached by a jump of localTime. With start_tq set,
// discovery is enabled only after the hold, at that localTime, so that the
// next window's time runs past 2^32.
task automatic period_case(string label, logic [31:0] period, int run_cycles, int unsigned start_tq = 0);
  logic [31:0] status;
  int first, waited;
  int unsigned first_start, target;
  longint offset, open_tq;
  reset_with_timeout(32'd200);
  first = pma.disc_log.size();
  open_tq = hold_end_tq(32'd200);
  if (start_tq != 0) begin
    do begin
      apb.read(A_STATUS, status);
      wait_cycles(20);
    end while (status[STATUS_DISC_HOLD] && tq_now() < open_tq + 1000);
    check(!status[STATUS_DISC_HOLD], $sformatf("%s: DISC_HOLD still set 1,000 TQ after its end", label));
    preset_local_time(start_tq);
  end
  apb.write(A_DISC_PERIOD, period);
  apb.write(A_CTRL, 32'h1);
  if (start_tq != 0) open_tq = tq_now();

  waited = 0;
  while (pma.disc_log.size() == first && waited < 20_000) begin
    wait_cycles(10);
    waited += 10;
  end
  check_first_window(label, first, open_tq);
  if (pma.disc_log.size() == first) return;
  first_start = pma.disc_log[first].start;

  wait_cycles(run_cycles);
  check(pma.disc_log.size() == first + 1,
        $sformatf("%s: DISC_PERIOD 0x%08h gave %0d more discovery windows in %0d cycles, the second %0d TQ after the first",
                  label, period, pma.disc_log.size() - first - 1, run_cycles,
                  pma.disc_log.size() > first + 1 ? pma.disc_log[first + 1].start - first_start : 0));
  $display("RESULT: %s disc_period=0x%08h first_window_at=0x%08h windows_in_run=%0d", label, period, first_start,
           pma.disc_log.size() - first);
  if (pma.disc_log.size() != first + 1) return;

  target = (first_start + period - 32'd4000) & ~32'd3;
  preset_local_time(target);
  waited = 0;
  while (pma.disc_log.size() == first + 1 && waited < 20_000) begin
    wait_cycles(10);
    waited += 10;
  end
  if (pma.disc_log.size() == first + 1) begin
    check(1'b0, $sformatf("%s: no second discovery window within 20,000 cycles of a jump to 4,000 TQ before it",
                          label));
    return;
  end
  offset = longint'($signed(pma.disc_log[first + 1].start - first_start - period));
  check(offset >= -HOLD_EARLY_TQ && offset <= DISC_FIRST_SLACK_TQ,
        $sformatf("%s: second discovery window %0d TQ off DISC_PERIOD 0x%08h after the first", label, offset,
                  period));
  $display("RESULT: %s second_window_off_period_tq=%0d", label, offset);
endtask

// Each period from the hold end near localTime 0, and from 0xC000_0000
task automatic test_disc_period_max();
  logic [31:0] periods[5] = '{32'h7FFF_FFFF, 32'h8000_0000, 32'h8000_0001, 32'hC000_0000, 32'hFFFF_FFFF};
  int run_cycles = 40_000;
  logic [31:0] single_period;
  int unsigned single_start = 0;
  void'($value$plusargs("period_cycles=%d", run_cycles));
  set_limit(10 * (longint'(run_cycles) + 60_000));
  pma.log_grants = 1'b1;

  // A single case for a rerun, as +period=<hex> with an optional +period_start=<hex>
  if ($value$plusargs("period=%h", single_period)) begin
    void'($value$plusargs("period_start=%h", single_start));
    period_case($sformatf("period_0x%08h_from_0x%08h", single_period, single_start), single_period, run_cycles,
                single_start);
    return;
  end

  foreach (periods[i]) begin
    period_case($sformatf("period_0x%08h", periods[i]), periods[i], run_cycles);
    period_case($sformatf("period_0x%08h_from_0xC0000000", periods[i]), periods[i], run_cycles, 32'hC000_0000);
  end
endtask

task automatic run_test_disc(string name, output bit found);
  found = 1'b1;
  case (name)
    "disc_hold_max": test_disc_hold_max();
    "disc_hold_end": test_disc_hold_end();
    "disc_period_max": test_disc_period_max();
    default: found = 1'b0;
  endcase
endtask
