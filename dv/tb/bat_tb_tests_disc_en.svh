// DISCOVERY ENABLE TOGGLES

localparam int DISC_EN_PERIOD = 40_000;
localparam int DISC_EN_TIMEOUT = 200;
localparam int DISC_EN_SWEEP_END = 204;  // localTime of the first cycle after the sweep
localparam int DISC_EN_LATE = 16;  // TQ from due to the take that still counts as at once
localparam int DISC_EN_EARLY = 8;  // TQ of take latency that can shorten a period
localparam int DISC_EN_WIN_TOL = 40;

int          disc_en_seen;  // discovery GATEs already checked
int unsigned disc_en_last;  // request time of the latest one

// The request time of a discovery window is read back from its GATE. On an
// idle schedule the start is now + GATE_LEAD + 200 with now the localTime one
// cycle after the take, and the GATE leaves between that now and the start
// less GATE_LEAD. A window placed behind another starts later, so its
// timestamp bounds the request instead. Every window here should have the
// schedule to itself, because DISC_PERIOD is three times its span.
task automatic disc_en_next_window(string label, int limit_tq, output int unsigned request, output bit found);
  longint waited = 0;
  int unsigned ts, placed;
  while (pma.disc_log.size() <= disc_en_seen && waited < longint'(limit_tq) * 5 / 4) begin
    wait_cycles(1);
    waited++;
  end
  found = pma.disc_log.size() > disc_en_seen;
  check(found, $sformatf("%s: no discovery GATE within %0d TQ", label, limit_tq));
  if (!found) return;
  ts = pma.disc_log[disc_en_seen].ts;
  placed = pma.disc_log[disc_en_seen].start - 32'(pma.gate_lead) - 32'd200;
  request = $signed(ts - placed) < 0 ? ts : placed;
  check($signed(ts - placed) >= 0 && $signed(ts - placed) <= 200,
        $sformatf("%s: GATE timestamp %0d is %0d TQ from its start less GATE_LEAD and 200, window not placed on an idle schedule",
                  label, ts, $signed(ts - placed)));
  $display("%s: discovery GATE at cycle %0d, start %0d, timestamp %0d, request %0d", label, cycle,
           pma.disc_log[disc_en_seen].start, ts, request);
  disc_en_seen++;
endtask

// A window whose request must follow the last one by DISC_PERIOD
task automatic disc_en_check_period(string label, string key, int unsigned request);
  int distance = $signed(request - disc_en_last);
  check(distance >= DISC_EN_PERIOD - DISC_EN_EARLY,
        $sformatf("%s: discovery requested %0d TQ after the last one, DISC_PERIOD is %0d", label, distance,
                  DISC_EN_PERIOD));
  check(distance <= DISC_EN_PERIOD + DISC_EN_LATE,
        $sformatf("%s: discovery requested %0d TQ after the last one, later than DISC_PERIOD %0d", label, distance,
                  DISC_EN_PERIOD));
  $display("RESULT: disc_en_toggle %s_period_tq=%0d", key, distance);
endtask

task automatic disc_en_write_ctrl(bit enable);
  bit error;
  apb.write_status(A_CTRL, ctrl_value(enable), error);
  check(!error, $sformatf("CTRL write with DISC_EN %0b completed with PSLVERR", enable));
endtask

task automatic test_disc_en_toggle();
  logic [31:0] status, value;
  int unsigned request, enabled_at;
  int gates_before, reads, offset;
  bit found, error;
  counters_t counts;
  set_limit(400_000);
  cfg_onu_timeout = DISC_EN_TIMEOUT;
  cfg_disc_period = DISC_EN_PERIOD;
  pma.log_grants = 1'b1;
  disc_en_seen = 0;

  // Hold shortened while it runs, discovery enabled before it ends
  reset_all();
  configure_timing();
  disc_en_write_ctrl(1'b1);
  apb.read(A_STATUS, status);
  check(status[STATUS_DISC_HOLD], $sformatf("discovery hold over at localTime %0d, before its end", local_tq()));
  check(pma.disc_log.size() == 0, "discovery GATE during the reset hold");

  // (a) First window as the hold ends, then one every DISC_PERIOD
  disc_en_next_window("hold end", 20_000, request, found);
  if (!found) return;
  offset = $signed(request - (DISC_EN_SWEEP_END + DISC_EN_TIMEOUT + 6400));
  check(offset >= -2 && offset <= DISC_EN_LATE,
        $sformatf("first discovery request %0d TQ after the end of the hold at %0d", offset,
                  DISC_EN_SWEEP_END + DISC_EN_TIMEOUT + 6400));
  $display("RESULT: disc_en_toggle hold_end_offset_tq=%0d", offset);
  disc_en_last = request;
  disc_en_next_window("periodic", DISC_EN_PERIOD + 5000, request, found);
  if (!found) return;
  disc_en_check_period("periodic", "periodic", request);
  disc_en_last = request;

  // (b) DISC_EN cleared just after a GATE and set 10 cycles later
  wait_cycles(5);
  disc_en_write_ctrl(1'b0);
  wait_cycles(10);
  disc_en_write_ctrl(1'b1);
  disc_en_next_window("short toggle", DISC_EN_PERIOD + 5000, request, found);
  if (!found) return;
  disc_en_check_period("short toggle", "short_toggle", request);
  disc_en_last = request;

  // (c) DISC_EN clear for longer than DISC_PERIOD, then a window at once
  wait_cycles(5);
  disc_en_write_ctrl(1'b0);
  gates_before = pma.gates_disc;
  while ($signed(local_tq() - (disc_en_last + DISC_EN_PERIOD + 5000)) < 0) wait_cycles(4);
  check(pma.gates_disc == gates_before,
        $sformatf("%0d discovery GATEs with DISC_EN clear", pma.gates_disc - gates_before));
  disc_en_seen = pma.disc_log.size();
  disc_en_write_ctrl(1'b1);
  enabled_at = local_tq();
  disc_en_next_window("long toggle", 2000, request, found);
  if (!found) return;
  offset = $signed(request - enabled_at);
  check(offset >= -1 && offset <= DISC_EN_LATE,
        $sformatf("discovery requested %0d TQ after DISC_EN was set, %0d TQ after the last one", offset,
                  $signed(request - disc_en_last)));
  $display("RESULT: disc_en_toggle long_toggle_offset_tq=%0d", offset);
  disc_en_last = request;

  // (d) In-service raise of WIN_TOL: sources stopped, schedule drained
  wait_cycles(5);
  disc_en_write_ctrl(1'b0);
  reads = 0;
  do begin
    apb.read(A_STATUS, status);
    reads++;
  end while (status[STATUS_SCHED_BUSY] && reads < 20_000);
  check(!status[STATUS_SCHED_BUSY], $sformatf("STATUS.SCHED_BUSY still set after %0d reads", reads));
  $display("schedule idle %0d TQ after the last discovery request", $signed(local_tq() - disc_en_last));
  apb.write_status(A_WIN_TOL, DISC_EN_WIN_TOL, error);
  check(!error, "WIN_TOL raise refused on an idle schedule");
  apb.read(A_WIN_TOL, value);
  check(value == DISC_EN_WIN_TOL, $sformatf("WIN_TOL %0d after the raise, expected %0d", value, DISC_EN_WIN_TOL));
  pma.olt_win_tol = DISC_EN_WIN_TOL;
  disc_en_write_ctrl(1'b1);
  disc_en_next_window("WIN_TOL raise", DISC_EN_PERIOD + 5000, request, found);
  if (!found) return;
  disc_en_check_period("WIN_TOL raise", "win_tol_raise", request);

  // Every discovery GATE sent, none cancelled, nothing on the upstream line
  wait_cycles(100);
  read_counters(counts);
  print_counters("counters", counts);
  check(counts[EV_DS_GATE_SENT] == pma.gates_disc && pma.gates_disc == pma.disc_log.size(),
        $sformatf("DS_GATE_SENT %0d, %0d discovery GATEs on the line, %0d logged", counts[EV_DS_GATE_SENT],
                  pma.gates_disc, pma.disc_log.size()));
  check(counts[EV_DS_GATE_CANCEL] == 0 && counts[EV_REG_DONE] == 0,
        $sformatf("GATE_CANCEL %0d and REG_DONE %0d, expected none", counts[EV_DS_GATE_CANCEL], counts[EV_REG_DONE]));
  check_clean(counts);
endtask

task automatic run_test_disc_en(string name, output bit found);
  found = 1'b1;
  case (name)
    "disc_en_toggle": test_disc_en_toggle();
    default: found = 1'b0;
  endcase
endtask
