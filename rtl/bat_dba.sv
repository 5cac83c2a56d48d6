// Allocation engine: one pass per allocation cycle, grants to bat_grant in rotation order.
module bat_dba
  import bat_pkg::*;
  import bat_dba_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    // Only the burst overheads, the lead, the cycle and the timeouts are read,
    // and now in whole TQ
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t  i_cfg,
    input time_t i_now,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    input logic [LLID_N-1:0] i_llid_registered,
    // Upstream rate and 1G FEC of each LLID, all 10G when left open
    input logic [LLID_N-1:0] i_llid_rate_1g,
    input logic [LLID_N-1:0] i_llid_fec,

    input logic         i_cfg_wr_valid,
    input llid_cfg_wr_t i_cfg_wr,

    input  logic       i_rpt_valid,
    input  report_wr_t i_rpt,
    output logic       o_rpt_ready,

    input tq_t i_horizon,

    // Requests to the allocator port of bat_grant
    output logic       o_req_valid,
    output grant_req_t o_req,
    input  logic       i_req_ready,

    output dba_status_t        o_status,
    output logic        [31:0] o_passes,
    output logic        [31:0] o_rpt_drop,
    output logic               o_overload
);

  localparam int GRANT_DEPTH = 8;
  localparam int GRANT_LEVEL_W = $clog2(GRANT_DEPTH + 1);
  localparam int ARRIVAL_TQ = 200 + 12509;  // earliest arrival less GATE_LEAD, at the largest RTT
  localparam int LEAD_TAIL_TQ = 6;  // placement's term now + LEAD + 6
  localparam int PASS_TQ = 3277;  // 4,096 cycles to offer a pass's requests
  localparam int STAMP_LSB = 11;
  localparam int POLL_SHIFT = 11;
  localparam int TIMEOUT_SHIFT = 13;
  localparam int TIMEOUT_UNITS_MAX = 16382;  // (2^27 - 2^14) >> 13
  localparam int SETUP_CYCLES = 4;
  localparam int T0_1G_TQ = (REPORT_LINE_1G + 1) / 2;  // REPORT-only 1G grant past its overheads
  localparam int T0_1G_FEC_TQ = (REPORT_LINE_1G_FEC + 1) / 2;

  // BOUNDARY
  // A boundary waits for the running pass to finish. The pass length bound
  // keeps that from happening at any DBA_CYCLE the registers accept.
  logic busy_r;
  logic first_due_r;
  tq_t last_boundary_r;
  tq_t next_boundary_r;
  logic time_due;
  logic time_behind;
  logic boundary;
  logic scan_done;
  logic excess_done;
  logic excess_done_r;
  logic issue_idle;
  logic pass_end;
  llid_t first_llid_r;
  llid_t next_first;
  logic scan_overload;
  logic overload_r;
  logic [31:0] passes_r;

  // localTime only moves forward, so it is never before the last boundary. A
  // boundary is taken at once if it is, because the next boundary time would
  // otherwise look far ahead until localTime came round to it.
  assign time_due = !tq_before(i_now.tq, next_boundary_r);
  assign time_behind = tq_before(i_now.tq, last_boundary_r);
  assign boundary = i_rst_n && !i_sweep_busy && !busy_r && (first_due_r || time_due || time_behind);
  assign pass_end = busy_r && excess_done_r && issue_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r          <= 1'b0;
      first_due_r     <= 1'b1;
      last_boundary_r <= '0;
      next_boundary_r <= '0;
      excess_done_r   <= 1'b0;
    end else begin
      if (boundary) begin
        busy_r          <= 1'b1;
        first_due_r     <= 1'b0;
        last_boundary_r <= i_now.tq;
        next_boundary_r <= i_now.tq + tq_t'(i_cfg.dba_cycle);
      end else if (pass_end) begin
        busy_r <= 1'b0;
      end
      if (boundary) excess_done_r <= 1'b0;
      else if (excess_done) excess_done_r <= 1'b1;
    end
  end

  // PASS VALUES
  // Taken at the boundary, then added up over the next cycles. The scan uses
  // the capacity and F(0) first 16 cycles after the boundary.
  logic [SETUP_CYCLES-1:0] setup_r;
  logic [CAP_W-1:0] cycle_r;
  logic [15:0] laser_on_r;
  logic [15:0] sync_time_r;
  logic [15:0] laser_off_r;
  logic [15:0] guard_r;
  logic [15:0] laser_on_1g_r;
  logic [15:0] sync_time_1g_r;
  logic [15:0] laser_off_1g_r;
  logic [CAP_W-1:0] lost_1g_r;
  logic [FOOT_W-1:0] foot_empty_1g_r;
  logic [FOOT_W-1:0] foot_empty_1g_fec_r;
  logic [15:0] gate_lead_r;
  logic [15:0] lead_r;
  tq_t horizon_r;
  logic [CAP_W-1:0] lost_r;
  logic [CAP_W:0] earliest_r;
  tq_t excess_r;
  logic [FOOT_W-1:0] foot_empty_r;
  logic [31-POLL_SHIFT:0] poll_units_r;
  logic [POLL_W-1:0] timeout_units_r;
  logic signed [32:0] horizon_over;
  logic signed [32:0] cap_rest;
  pass_param_t param_r;

  assign horizon_over = 33'(horizon_r) - 33'(earliest_r);
  assign cap_rest = 33'(cycle_r) - 33'(excess_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= '0;
    end else begin
      setup_r <= {setup_r[SETUP_CYCLES-2:0], boundary};
    end
  end

  always_ff @(posedge i_clk) begin
    if (boundary) begin
      cycle_r <= i_cfg.dba_cycle;
      laser_on_r <= i_cfg.laser_on;
      sync_time_r <= i_cfg.sync_time;
      laser_off_r <= i_cfg.laser_off;
      guard_r <= i_cfg.guard;
      laser_on_1g_r <= i_cfg.laser_on_1g;
      sync_time_1g_r <= i_cfg.sync_time_1g;
      laser_off_1g_r <= i_cfg.laser_off_1g;
      gate_lead_r <= i_cfg.gate_lead;
      lead_r <= i_cfg.rx_reset_lead;
      horizon_r <= i_horizon;
      param_r.now_unit <= i_now.tq[STAMP_LSB+:STAMP_W];
      poll_units_r <= i_cfg.dba_poll[31:POLL_SHIFT];
      timeout_units_r <= i_cfg.onu_timeout[31:TIMEOUT_SHIFT] > (32-TIMEOUT_SHIFT)'(TIMEOUT_UNITS_MAX)
          ? POLL_W'(TIMEOUT_UNITS_MAX) : POLL_W'(i_cfg.onu_timeout[31:TIMEOUT_SHIFT]);
    end
    if (setup_r[0]) begin
      param_r.poll_units <= poll_units_r < (32-POLL_SHIFT)'(timeout_units_r)
          ? POLL_W'(poll_units_r) : timeout_units_r;
      lost_r <= CAP_W'(laser_on_r) + CAP_W'(sync_time_r);
      param_r.og <= CAP_W'(laser_off_r) + CAP_W'(guard_r);
      lost_1g_r <= CAP_W'(laser_on_1g_r) + CAP_W'(sync_time_1g_r);
      param_r.og_1g <= CAP_W'(laser_off_1g_r) + CAP_W'(guard_r);
      earliest_r <= (CAP_W + 1)'(PASS_TQ) + ((CAP_W + 1)'(gate_lead_r) + (CAP_W + 1)'(ARRIVAL_TQ)
          > (CAP_W + 1)'(lead_r) + (CAP_W + 1)'(LEAD_TAIL_TQ)
          ? (CAP_W + 1)'(gate_lead_r) + (CAP_W + 1)'(ARRIVAL_TQ)
          : (CAP_W + 1)'(lead_r) + (CAP_W + 1)'(LEAD_TAIL_TQ));
    end
    if (setup_r[1]) begin
      excess_r          <= horizon_over < 0 ? '0 : horizon_over[31:0];
      param_r.lostog    <= SUM_W'(lost_r) + SUM_W'(param_r.og);
      param_r.lostog_1g <= SUM_W'(lost_1g_r) + SUM_W'(param_r.og_1g);
    end
    if (setup_r[2]) begin
      param_r.cap <= cap_rest < 0 ? '0 : cap_rest[CAP_W-1:0];
      foot_empty_r <= FOOT_W'(param_r.lostog) + FOOT_W'(T0_BLOCKS_TQ);
      foot_empty_1g_r <= FOOT_W'(param_r.lostog_1g) + FOOT_W'(T0_1G_TQ);
      foot_empty_1g_fec_r <= FOOT_W'(param_r.lostog_1g) + FOOT_W'(T0_1G_FEC_TQ);
    end
    if (setup_r[3]) begin
      param_r.cap_fits_f0 <= FOOT_W'(param_r.cap) >= foot_empty_r;
      param_r.cap_fits_f0_1g[0] <= FOOT_W'(param_r.cap) >= foot_empty_1g_r;
      param_r.cap_fits_f0_1g[1] <= FOOT_W'(param_r.cap) >= foot_empty_1g_fec_r;
    end
  end

  // REPORTS
  logic rpt_rd;
  llid_t rpt_rd_llid;
  logic rpt_rd_clear;
  logic [31:0] rpt_rd_bytes;
  logic rpt_rd_present;

  bat_dba_rpt u_rpt (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sweep_busy     (i_sweep_busy),
      .i_sweep_addr     (i_sweep_addr),
      .i_llid_registered(i_llid_registered),
      .i_rpt_valid      (i_rpt_valid),
      .i_rpt            (i_rpt),
      .o_rpt_ready      (o_rpt_ready),
      .i_rd             (rpt_rd),
      .i_rd_llid        (rpt_rd_llid),
      .i_clear          (rpt_rd_clear),
      .o_rd_bytes       (rpt_rd_bytes),
      .o_rd_present     (rpt_rd_present),
      .o_drop_count     (o_rpt_drop)
  );

  // SCAN
  logic add_valid;
  served_t add;
  scan_result_t scan_result;

  bat_dba_scan u_scan (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sweep_busy     (i_sweep_busy),
      .i_sweep_addr     (i_sweep_addr),
      .i_cfg_wr_valid   (i_cfg_wr_valid),
      .i_cfg_wr         (i_cfg_wr),
      .i_start          (boundary),
      .i_first          (first_llid_r),
      .i_llid_registered(i_llid_registered),
      .i_llid_rate_1g   (i_llid_rate_1g),
      .i_llid_fec       (i_llid_fec),
      .i_param          (param_r),
      .o_rpt_rd         (rpt_rd),
      .o_rpt_llid       (rpt_rd_llid),
      .o_rpt_clear      (rpt_rd_clear),
      .i_rpt_bytes      (rpt_rd_bytes),
      .i_rpt_present    (rpt_rd_present),
      .o_add_valid      (add_valid),
      .o_add            (add),
      .o_done           (scan_done),
      .o_result         (scan_result),
      .o_overload       (scan_overload),
      .o_next_first     (next_first)
  );

  // EXCESS AND GRANTS
  logic grant_valid;
  dba_grant_t grant;
  logic grant_rate_1g;
  logic [GRANT_LEVEL_W-1:0] grant_level;

  bat_dba_excess #(
      .GRANT_DEPTH(GRANT_DEPTH)
  ) u_excess (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pass_start   (boundary),
      .i_add_valid    (add_valid),
      .i_add          (add),
      .i_start        (scan_done),
      .i_result       (scan_result),
      .i_og           (param_r.og),
      .i_og_1g        (param_r.og_1g),
      .o_grant_valid  (grant_valid),
      .o_grant        (grant),
      .o_grant_rate_1g(grant_rate_1g),
      .i_grant_level  (grant_level),
      .o_done         (excess_done)
  );

  bat_dba_issue #(
      .DEPTH(GRANT_DEPTH)
  ) u_issue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_grant_valid    (grant_valid),
      .i_grant          (grant),
      .i_grant_rate_1g  (grant_rate_1g),
      .o_level          (grant_level),
      .i_og             (param_r.og),
      .i_og_1g          (param_r.og_1g),
      .i_llid_registered(i_llid_registered),
      .o_req_valid      (o_req_valid),
      .o_req            (o_req),
      .i_req_ready      (i_req_ready),
      .o_idle           (issue_idle)
  );

  // STATUS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_llid_r <= '0;
      overload_r   <= 1'b0;
      passes_r     <= '0;
      o_overload   <= 1'b0;
    end else begin
      o_overload <= pass_end && scan_overload;
      if (scan_done) first_llid_r <= next_first;
      if (pass_end) begin
        overload_r <= scan_overload;
        passes_r   <= passes_r + 32'd1;
      end
    end
  end

  assign o_status.overload = overload_r;
  assign o_status.busy = busy_r;
  assign o_passes = passes_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_h0_terms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup_r[1] |-> int'(earliest_r) >= int'(gate_lead_r) + ARRIVAL_TQ + PASS_TQ
      && int'(earliest_r) >= int'(lead_r) + LEAD_TAIL_TQ + PASS_TQ
      && (int'(earliest_r) == int'(gate_lead_r) + ARRIVAL_TQ + PASS_TQ
      || int'(earliest_r) == int'(lead_r) + LEAD_TAIL_TQ + PASS_TQ))
  else $error("bat_dba: H0 is not max(GATE_LEAD + 12709, LEAD + 6) + 3277");

  // Cycles of the pass, less those in which bat_grant held a request back
  localparam int PASS_CYCLES_MAX = 1600;
  int pass_cycles;
  int cap_used;
  logic [LLID_N-1:0] served_in_pass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || boundary) begin
      pass_cycles <= 0;
      cap_used <= 0;
      served_in_pass <= '0;
    end else begin
      if (busy_r && !(o_req_valid && !i_req_ready)) pass_cycles <= pass_cycles + 1;
      if (grant_valid)
        cap_used <= cap_used + int'(grant.len) + (grant_rate_1g ? int'(param_r.og_1g) : int'(param_r.og));
      if (add_valid) served_in_pass[add.llid] <= 1'b1;
    end
  end

  a_pass_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> pass_cycles <= PASS_CYCLES_MAX)
  else $error("bat_dba: pass longer than its bound");

  a_footprint_within_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && !setup_r[0] && !setup_r[1] && !setup_r[2] && !setup_r[3] |-> cap_used <= int'(
      param_r.cap))
  else $error("bat_dba: footprints of a pass past its capacity");

  a_request_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> busy_r && served_in_pass[o_req.llid])
  else $error("bat_dba: request for an LLID the pass did not serve");

  a_request_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> i_llid_registered[o_req.llid] && !o_req.disc)
  else $error("bat_dba: request for an LLID that is not REGISTERED");

  a_setup_before_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) add_valid |-> setup_r == '0)
  else $error("bat_dba: capacity used before it was formed");

  a_cycle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      boundary |-> i_cfg.dba_cycle <= 17'd125000)
  else $error("bat_dba: DBA_CYCLE past 125,000 TQ");

  a_no_request_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy_r |-> !o_req_valid && !grant_valid)
  else $error("bat_dba: request outside a pass");

  // A request is withdrawn only when its LLID stops being REGISTERED
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> !o_req_valid || $stable(
      o_req
  ))
  else $error("bat_dba: request changed while waiting");
`endif

endmodule
