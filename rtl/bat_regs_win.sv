// Host RAM windows: the LLID config and report tables, and the other units' tables.
module bat_regs_win
  import bat_pkg::*;
  import bat_regs_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    // One access at a time from the APB slave, given up while i_abort is high
    input  logic               i_abort,
    input  logic               i_start,
    input  win_target_e        i_target,
    input  logic               i_write,
    input  logic        [ 1:0] i_sel,
    input  llid_t              i_llid,
    input  logic        [31:0] i_wdata,
    input  logic        [ 4:0] i_cnt,     // MIB word
    output logic               o_done,
    output logic        [31:0] o_rdata,

    // Latest REPORT per LLID
    input  logic       i_rpt_valid,
    input  report_wr_t i_rpt,
    output logic       o_rpt_ready,

    // Windows into the discovery and grant units
    output logic             o_disc_host_valid,
    output host_req_t        o_disc_host,
    input  logic             i_disc_host_ack,
    input  logic      [31:0] i_disc_host_rdata,
    output logic             o_grant_host_valid,
    output host_req_t        o_grant_host,
    input  logic             i_grant_host_ack,
    input  logic      [31:0] i_grant_host_rdata,

    // Window into the statistics unit
    output logic               o_stats_host_valid,
    output stats_host_t        o_stats_host,
    input  logic               i_stats_host_ack,
    input  logic        [31:0] i_stats_host_rdata
);

  logic busy_r;
  win_target_e target_r;
  logic issued_r;
  host_req_t req_r;
  logic own_target;
  logic own_issue;
  logic own_done;
  logic remote_done;
  logic disc_active;
  logic grant_active;
  logic stats_active;
  logic stats_orphan_r;
  logic [4:0] cnt_r;
  stats_host_t stats_orphan_req_r;
  logic disc_orphan_r;
  logic grant_orphan_r;
  host_req_t disc_orphan_req_r;
  host_req_t grant_orphan_req_r;

  logic cfg_en;
  logic cfg_we;
  llid_t cfg_addr;
  localparam logic [31:0] LLID_CFG_MASK = 32'hFFFF_7FFF;  // admin, max and guaranteed rates

  logic [31:0] cfg_wdata;
  logic [31:0] cfg_rdata;

  logic rpt_fifo_ready;
  logic rpt_fifo_valid;
  report_wr_t rpt_fifo_data;
  logic [$clog2(REPORT_FIFO_DEPTH+1)-1:0] rpt_fifo_level;
  logic rpt_drain;
  logic report_en;
  logic report_we;
  llid_t report_addr;
  logic [31:0] report_wdata;
  logic [31:0] report_rdata;

  // ACCESS STATE
  // An own-table access issues in its first busy cycle and ends on the next.
  // A remote one holds its request until the unit answers. i_abort ends any
  // access at once, and an own-table access that has issued keeps its effect.
  assign own_target = target_r == WIN_CFG || target_r == WIN_REPORT;
  assign own_issue = busy_r && own_target && !issued_r;
  assign own_done = busy_r && own_target && issued_r;
  assign disc_active = busy_r && target_r == WIN_DISC;
  assign grant_active = busy_r && target_r == WIN_GRANT;
  assign stats_active = busy_r && target_r == WIN_STATS;
  assign remote_done = (disc_active && !disc_orphan_r && i_disc_host_ack)
      || (grant_active && !grant_orphan_r && i_grant_host_ack)
      || (stats_active && !stats_orphan_r && i_stats_host_ack);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      issued_r <= 1'b0;
      target_r <= WIN_CFG;
      req_r    <= '0;
      cnt_r    <= '0;
    end else if (i_start) begin
      busy_r      <= 1'b1;
      issued_r    <= 1'b0;
      target_r    <= i_target;
      req_r.write <= i_write;
      req_r.sel   <= i_sel;
      req_r.llid  <= i_llid;
      req_r.wdata <= i_wdata;
      cnt_r       <= i_cnt;
    end else if (o_done || i_abort) begin
      busy_r   <= 1'b0;
      issued_r <= 1'b0;
    end else if (own_issue) begin
      issued_r <= 1'b1;
    end
  end

  assign o_done = own_done || remote_done;

  always_comb begin
    case (target_r)
      WIN_CFG:    o_rdata = cfg_rdata;
      WIN_REPORT: o_rdata = report_rdata;
      WIN_DISC:   o_rdata = i_disc_host_rdata;
      WIN_GRANT:  o_rdata = i_grant_host_rdata;
      WIN_STATS:  o_rdata = i_stats_host_rdata;
      default:    o_rdata = i_grant_host_rdata;
    endcase
  end

  // REMOTE TABLES
  // A request that i_abort leaves unanswered stays out until the unit answers,
  // because the unit may have taken it already, and the answer is dropped. A
  // new access to that unit waits for it, while one to any other table starts
  // at once. This keeps the first access after an APB reset within the wait
  // bound.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disc_orphan_r      <= 1'b0;
      grant_orphan_r     <= 1'b0;
      disc_orphan_req_r  <= '0;
      grant_orphan_req_r <= '0;
      stats_orphan_r     <= 1'b0;
      stats_orphan_req_r <= '0;
    end else begin
      if (disc_orphan_r) begin
        if (i_disc_host_ack) disc_orphan_r <= 1'b0;
      end else if (i_abort && disc_active && !i_disc_host_ack) begin
        disc_orphan_r     <= 1'b1;
        disc_orphan_req_r <= req_r;
      end
      if (grant_orphan_r) begin
        if (i_grant_host_ack) grant_orphan_r <= 1'b0;
      end else if (i_abort && grant_active && !i_grant_host_ack) begin
        grant_orphan_r     <= 1'b1;
        grant_orphan_req_r <= req_r;
      end
      if (stats_orphan_r) begin
        if (i_stats_host_ack) stats_orphan_r <= 1'b0;
      end else if (i_abort && stats_active && !i_stats_host_ack) begin
        stats_orphan_r     <= 1'b1;
        stats_orphan_req_r <= '{link: req_r.llid, cnt: cnt_r};
      end
    end
  end

  assign o_disc_host_valid = disc_active || disc_orphan_r;
  assign o_disc_host = disc_orphan_r ? disc_orphan_req_r : req_r;
  assign o_grant_host_valid = grant_active || grant_orphan_r;
  assign o_grant_host = grant_orphan_r ? grant_orphan_req_r : req_r;
  assign o_stats_host_valid = stats_active || stats_orphan_r;
  assign o_stats_host = stats_orphan_r ? stats_orphan_req_r : '{link: req_r.llid, cnt: cnt_r};

  // LLID CONFIG TABLE
  // Bit 15 is not a field, so it is never stored and reads zero
  always_comb begin
    cfg_en    = 1'b0;
    cfg_we    = 1'b0;
    cfg_addr  = req_r.llid;
    cfg_wdata = req_r.wdata & LLID_CFG_MASK;
    if (!i_rst_n) begin
      cfg_en = 1'b0;
    end else if (i_sweep_busy) begin
      cfg_en    = 1'b1;
      cfg_we    = 1'b1;
      cfg_addr  = i_sweep_addr;
      cfg_wdata = '0;
    end else if (own_issue && target_r == WIN_CFG) begin
      cfg_en = 1'b1;
      cfg_we = req_r.write;
    end
  end

  bat_ram_1p #(
      .DEPTH(LLID_N),
      .WIDTH(32)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_en   (cfg_en),
      .i_we   (cfg_we),
      .i_addr (cfg_addr),
      .i_wdata(cfg_wdata),
      .o_rdata(cfg_rdata)
  );

  // REPORT TABLE
  // REPORTs queue in a FIFO and are written whenever the host is not using
  // the port. The host takes at most one cycle in four, so the FIFO holds at
  // most one entry at the REPORT rate of the line.
  bat_fifo #(
      .WIDTH         ($bits(report_wr_t)),
      .DEPTH         (REPORT_FIFO_DEPTH),
      .OVERFLOW_CHECK(1'b0)
  ) u_rpt_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rpt_valid && !i_sweep_busy),
      .i_data (i_rpt),
      .o_ready(rpt_fifo_ready),
      .o_valid(rpt_fifo_valid),
      .o_data (rpt_fifo_data),
      .i_ready(rpt_drain),
      .o_level(rpt_fifo_level)
  );

  assign o_rpt_ready = i_rst_n && !i_sweep_busy && rpt_fifo_ready;
  assign rpt_drain   = rpt_fifo_valid && !i_sweep_busy && !(own_issue && target_r == WIN_REPORT);

  always_comb begin
    report_en    = 1'b0;
    report_we    = 1'b0;
    report_addr  = req_r.llid;
    report_wdata = '0;
    if (!i_rst_n) begin
      report_en = 1'b0;
    end else if (i_sweep_busy) begin
      report_en   = 1'b1;
      report_we   = 1'b1;
      report_addr = i_sweep_addr;
    end else if (own_issue && target_r == WIN_REPORT) begin
      report_en = 1'b1;
    end else if (rpt_drain) begin
      report_en    = 1'b1;
      report_we    = 1'b1;
      report_addr  = rpt_fifo_data.llid;
      report_wdata = rpt_fifo_data.bytes;
    end
  end

  bat_ram_1p #(
      .DEPTH(LLID_N),
      .WIDTH(32)
  ) u_report_ram (
      .i_clk  (i_clk),
      .i_en   (report_en),
      .i_we   (report_we),
      .i_addr (report_addr),
      .i_wdata(report_wdata),
      .o_rdata(report_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("bat_regs_win: access started while one is in progress");

  a_no_sweep_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !i_sweep_busy)
  else $error("bat_regs_win: access started during the sweep");

  a_report_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && target_r == WIN_REPORT |-> !req_r.write)
  else $error("bat_regs_win: write to the read-only report table");

  a_rpt_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rpt_fifo_level != $bits(
      rpt_fifo_level
  )'(REPORT_FIFO_DEPTH))
  else $error("bat_regs_win: REPORT FIFO full, REPORTs may be refused");

  a_ack_only_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_disc_host_ack |-> o_disc_host_valid) and (i_grant_host_ack |-> o_grant_host_valid)
      and (i_stats_host_ack |-> o_stats_host_valid))
  else $error("bat_regs_win: host window answer with no request");

  a_disc_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disc_host_valid && !i_disc_host_ack |=> o_disc_host_valid && $stable(
      o_disc_host
  ))
  else $error("bat_regs_win: discovery window request dropped or changed before its answer");

  a_grant_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_host_valid && !i_grant_host_ack |=> o_grant_host_valid && $stable(
      o_grant_host
  ))
  else $error("bat_regs_win: grant window request dropped or changed before its answer");
`endif

endmodule
