// APB4 register file, configuration, host grant FIFO and interrupt.
module bat_regs
  import bat_pkg::*;
  import bat_regs_pkg::*;
#(
    parameter  bit STATS_EN  = 1'b0,
    parameter  bit US1G_EN   = 1'b0,
    localparam int COUNTS_1G = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_presetn,

    // APB4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] i_pprot,    // ignored by the register map
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    output cfg_t o_cfg,

    // LOCAL_TIME shows whole TQ, and only interrupt events are read
    /* verilator lint_off UNUSEDSIGNAL */
    input time_t    i_now,
    input evt_vec_t i_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     i_sweep_busy,
    input llid_t    i_sweep_addr,
    input logic     i_fatal,

    // LLID state from discovery
    input logic               i_disc_hold,
    input logic  [LLID_N-1:0] i_llid_registered,
    input logic  [LLID_N-1:0] i_llid_active,
    input llid_t              i_last_reg,
    input llid_t              i_last_dereg,

    // Raises of WIN_TOL and the receiver reset lead
    input  logic i_sched_busy,
    output logic o_place_hold,

    // Host grant requests and deregistration
    output logic       o_hgrant_valid,
    output grant_req_t o_hgrant,
    input  logic       i_hgrant_ready,
    output logic       o_hdereg_valid,
    output llid_t      o_hdereg_llid,
    input  logic       i_hdereg_ready,

    input  logic       i_rpt_valid,
    input  report_wr_t i_rpt,
    output logic       o_rpt_ready,

    // Host windows into other units
    output logic             o_disc_host_valid,
    output host_req_t        o_disc_host,
    input  logic             i_disc_host_ack,
    input  logic      [31:0] i_disc_host_rdata,
    output logic             o_grant_host_valid,
    output host_req_t        o_grant_host,
    input  logic             i_grant_host_ack,
    input  logic      [31:0] i_grant_host_rdata,

    // Allocator
    output logic                o_cfg_wr_valid,
    output llid_cfg_wr_t        o_cfg_wr,
    input  dba_status_t         i_dba_status,
    input  logic         [31:0] i_dba_passes,
    input  logic         [31:0] i_dba_rpt_drop,
    input  logic                i_dba_overload,

    // Port counters
    output logic                       o_cnt_clear,
    input  logic [     EV_N-1:0][31:0] i_counts,
    input  logic [         31:0]       i_sym_count,
    // US1G_CODE_ERR, FEC1G_CW_CORR, FEC1G_SYMBOLS, FEC1G_CW_FAIL, US1G_BUF_DROP
    input  logic [COUNTS_1G-1:0][31:0] i_counts_1g,

    // Per-link counters
    output logic                            o_stats_cmd_valid,
    output stats_cmd_t                      o_stats_cmd,
    input  stats_status_t                   i_stats_status,
    input  logic          [MIB_N-1:0][31:0] i_stats_snap,
    output logic                            o_stats_host_valid,
    output stats_host_t                     o_stats_host,
    input  logic                            i_stats_host_ack,
    input  logic          [     31:0]       i_stats_host_rdata,

    output evt_vec_t o_evt
);

  // ADDRESS MAP
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_CTRL = 16'h0004;
  localparam logic [15:0] A_STATUS = 16'h0008;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] A_LAST_LLID = 16'h0018;
  localparam logic [15:0] A_LOCAL_TIME = 16'h001C;
  localparam logic [15:0] A_OLT_MAC_LO = 16'h0020;
  localparam logic [15:0] A_OLT_MAC_HI = 16'h0024;
  localparam logic [15:0] A_LASER_ON = 16'h0030;
  localparam logic [15:0] A_LASER_OFF = 16'h0034;
  localparam logic [15:0] A_SYNC_TIME = 16'h0038;
  localparam logic [15:0] A_GUARD = 16'h003C;
  localparam logic [15:0] A_WIN_TOL = 16'h0040;
  localparam logic [15:0] A_BD_TOL = 16'h0044;
  localparam logic [15:0] A_GATE_LEAD = 16'h0048;
  localparam logic [15:0] A_DISC_PERIOD = 16'h004C;
  localparam logic [15:0] A_DISC_LEN = 16'h0050;
  localparam logic [15:0] A_ONU_TIMEOUT = 16'h0054;
  localparam logic [15:0] A_ACK_LEN = 16'h0058;
  localparam logic [15:0] A_RX_RESET_LEAD = 16'h005C;
  localparam logic [15:0] A_US_SEED_LO = 16'h0060;
  localparam logic [15:0] A_US_SEED_HI = 16'h0064;
  localparam logic [15:0] A_HGRANT = 16'h0070;
  localparam logic [15:0] A_HGRANT_STATUS = 16'h0074;
  localparam logic [15:0] A_DEREG = 16'h0078;
  localparam logic [15:0] A_STATS_CMD = 16'h0094;
  localparam logic [15:0] A_STATS_STATUS = 16'h0098;
  localparam logic [15:0] A_DBA_CYCLE = 16'h0080;
  localparam logic [15:0] A_DBA_POLL = 16'h0084;
  localparam logic [15:0] A_DBA_STATUS = 16'h0088;
  localparam logic [15:0] A_DBA_PASSES = 16'h008C;
  localparam logic [15:0] A_DBA_RPT_DROP = 16'h0090;
  localparam logic [15:0] A_COUNT = 16'h0100;  // 32 words
  localparam logic [15:0] A_LASER_ON_1G = 16'h00A0;
  localparam logic [15:0] A_LASER_OFF_1G = 16'h00A4;
  localparam logic [15:0] A_SYNC_TIME_1G = 16'h00A8;
  localparam logic [15:0] A_FEC_SYMBOLS = 16'h0180;
  localparam logic [15:0] A_COUNT_1G = 16'h0184;  // 5 words
  localparam logic [15:0] A_REGISTERED = 16'h0200;  // 8 words
  localparam logic [15:0] A_ACTIVE = 16'h0220;  // 8 words
  localparam logic [15:0] A_SNAP = 16'h0300;  // 32 words
  localparam logic [15:0] A_WINDOWS = 16'h1000;  // 1 KiB per table
  localparam int WINDOW_N = 7;
  localparam logic [15:0] A_MIB = 16'h4000;  // 128 bytes per link
  localparam logic [15:0] A_MIB_END = 16'hC000;

  localparam logic [31:0] ID_VALUE = 32'hBA70_0101;
  localparam logic [3:0] BD_TOL_LIMIT = 4'(BD_TOL_MAX);
  // The decoder needs 5 TQ between bursts (bat_us_fec lane spacing)
  localparam logic [15:0] SYNC_TIME_MIN = 16'd5;
  // Four idle ordered sets for comma alignment ahead of the first /S/
  localparam logic [15:0] SYNC_TIME_1G_MIN = 16'd4;
  // Keeps the 1G REGISTER_ACK grant inside its 16-bit length
  localparam logic [15:0] OVERHEAD_1G_MAX = 16'd16_383;
  localparam logic [1:0] DISC_RATE_BOTH = 2'd2;
  localparam logic [31:0] DBA_CYCLE_MIN = 32'd15_625;
  localparam logic [31:0] DBA_CYCLE_MAX = 32'd125_000;
  localparam logic [31:0] LLID_CFG_FIELDS = 32'hFFFF_7FFF;
  // A burst holds the receiver reset off until 7 TQ past its window end plus WIN_TOL
  localparam logic [15:0] RESET_TAIL_TQ = 16'd7;

  typedef enum logic [2:0] {
    WR_NONE,
    WR_RW,
    WR_W1C,
    WR_HGRANT,
    WR_DEREG,
    WR_STATS_CMD
  } wr_kind_e;

  // DECODE
  logic setup;
  logic complete;
  logic [15:0] addr;
  logic dec_window;
  logic dec_mib;
  logic [2:0] win_num;
  win_target_e win_target;
  logic [1:0] win_sel;
  logic win_read_only;
  logic dec_known;
  logic dec_read_only;
  wr_kind_e dec_wr_kind;
  logic [31:0] dec_rdata;
  logic dec_err;
  logic [15:0] setup_mask;
  logic [15:0] setup_word;
  logic raise;
  logic raise_taken;

  // APB STATE, reset by i_presetn only
  logic pready_r;
  logic pslverr_r;
  logic [31:0] prdata_r;
  logic acc_write_r;
  wr_kind_e acc_wr_kind_r;
  logic [15:0] acc_addr_r;
  logic [31:0] acc_wdata_r;
  logic [3:0] acc_strb_r;
  logic acc_win_wait_r;

  // WINDOW ENGINE
  logic win_start;
  win_target_e win_start_target;
  logic win_start_write;
  llid_t win_start_llid;
  logic [31:0] win_start_wdata;
  logic win_done;
  logic [31:0] win_rdata;

  // CONFIGURATION AND STATUS, reset by i_rst_n only
  logic [IRQ_N-1:0] irq_enable_r;
  logic [IRQ_N-1:0] irq_status_r;
  logic [IRQ_N-1:0] irq_set;
  logic [IRQ_N-1:0] irq_clear;
  cfg_t cfg_r;
  logic [15:0] reset_lead_min;
  logic fatal_r;
  logic wr_fire;
  logic [31:0] wr_mask;
  logic [31:0] wr_word;
  logic cnt_clear_r;
  logic hgrant_push;
  logic hgrant_fifo_ready;
  logic [4:0] hgrant_level;
  logic hgrant_overflow_r;
  logic dereg_valid_r;
  llid_t dereg_llid_r;
  logic stats_cmd_valid_r;
  stats_cmd_t stats_cmd_r;
  logic stats_busy;
  logic hold_first_r;
  logic place_hold_r;

  assign addr = {i_paddr[15:2], 2'b00};
  assign setup = i_presetn && i_psel && !i_penable;
  assign complete = i_presetn && i_psel && i_penable && pready_r;

  // RAM windows: 0x1000 LLID_CFG, 0x1400 LLID_REPORT, 0x1800 RTT,
  // 0x1C00 ONU_MAC_LO, 0x2000 ONU_MAC_HI, 0x2400 LAST_SEEN, 0x2800 LLID_STATE
  assign win_num = 3'(addr[15:10] - A_WINDOWS[15:10]);
  assign dec_mib = addr >= A_MIB && addr < A_MIB_END;
  assign dec_window = (addr >= A_WINDOWS && addr < A_WINDOWS + 16'(WINDOW_N * 1024))
      || (STATS_EN && dec_mib);

  always_comb begin
    win_target    = WIN_DISC;
    win_sel       = 2'(win_num - 3'd3);
    win_read_only = 1'b1;
    case (win_num)
      3'd0: begin
        win_target    = WIN_CFG;
        win_sel       = 2'd0;
        win_read_only = 1'b0;
      end
      3'd1: begin
        win_target = WIN_REPORT;
        win_sel    = 2'd0;
      end
      3'd2: begin
        win_target = WIN_GRANT;
        win_sel    = 2'd0;
      end
      default: ;
    endcase
    if (dec_mib) begin
      win_target    = WIN_STATS;
      win_sel       = 2'd0;
      win_read_only = 1'b1;
    end
  end

  // FLOP REGISTER READ DECODE
  always_comb begin
    dec_known     = 1'b1;
    dec_read_only = 1'b1;
    dec_wr_kind   = WR_NONE;
    dec_rdata     = '0;
    if (addr >= A_COUNT && addr < A_COUNT + 16'(EV_N * 4)) begin
      dec_rdata = i_counts[addr[6:2]];
    end else if (addr >= A_REGISTERED && addr < A_REGISTERED + 16'h20) begin
      dec_rdata = i_llid_registered[32*addr[4:2]+:32];
    end else if (addr >= A_ACTIVE && addr < A_ACTIVE + 16'h20) begin
      dec_rdata = i_llid_active[32*addr[4:2]+:32];
    end else if (addr >= A_SNAP && addr < A_SNAP + 16'(MIB_WORDS * 4)) begin
      dec_rdata = (STATS_EN && 32'(addr[6:2]) < MIB_N) ? i_stats_snap[addr[6:2]] : '0;
    end else if (dec_mib) begin
      // Without the statistics unit the MIB window reads zero
      dec_rdata = '0;
    end else begin
      case (addr)
        A_ID: dec_rdata = ID_VALUE;
        A_CTRL: begin
          dec_rdata     = ctrl_word();
          dec_read_only = 1'b0;
          dec_wr_kind   = WR_RW;
        end
        A_STATUS: dec_rdata = {28'd0, i_sched_busy, i_disc_hold, fatal_r || i_fatal, i_sweep_busy};
        A_IRQ_STATUS: begin
          dec_rdata     = 32'(irq_status_r);
          dec_read_only = 1'b0;
          dec_wr_kind   = WR_W1C;
        end
        A_IRQ_ENABLE: begin
          dec_rdata     = 32'(irq_enable_r);
          dec_read_only = 1'b0;
          dec_wr_kind   = WR_RW;
        end
        A_LAST_LLID: dec_rdata = {8'd0, i_last_dereg, 8'd0, i_last_reg};
        A_LOCAL_TIME: dec_rdata = i_now.tq;
        A_HGRANT_STATUS: dec_rdata = {23'd0, !hgrant_fifo_ready, 3'd0, hgrant_level};
        A_FEC_SYMBOLS: dec_rdata = i_sym_count;
        A_COUNT_1G, A_COUNT_1G + 16'h4, A_COUNT_1G + 16'h8, A_COUNT_1G + 16'hC, A_COUNT_1G + 16'h10:
        dec_rdata = US1G_EN ? i_counts_1g[3'((addr-A_COUNT_1G)>>2)] : '0;
        A_DBA_STATUS: dec_rdata = {30'd0, i_dba_status.busy, i_dba_status.overload};
        A_DBA_PASSES: dec_rdata = i_dba_passes;
        A_DBA_RPT_DROP: dec_rdata = i_dba_rpt_drop;
        A_HGRANT: begin
          dec_read_only = 1'b0;
          dec_wr_kind   = WR_HGRANT;
        end
        A_DEREG: begin
          dec_read_only = 1'b0;
          dec_wr_kind   = WR_DEREG;
        end
        A_STATS_CMD: begin
          dec_read_only = !STATS_EN;
          dec_wr_kind   = STATS_EN ? WR_STATS_CMD : WR_NONE;
        end
        A_STATS_STATUS: begin
          dec_rdata = STATS_EN ? {16'd0, i_stats_status.snap_link, 7'd0, stats_busy} : '0;
        end
        default: begin
          dec_rdata     = cfg_word(addr);
          dec_known     = cfg_known(addr);
          dec_read_only = !dec_known;
          dec_wr_kind   = dec_known ? WR_RW : WR_NONE;
        end
      endcase
    end
  end

  // RAISES
  // A write that raises WIN_TOL or the lead in use is judged on the word that
  // its strobes leave, and the stored values cannot move before it completes.
  assign setup_mask = {{8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign raise = i_pwrite && ((addr == A_WIN_TOL && setup_word[7:0] > cfg_r.win_tol)
      || (addr == A_RX_RESET_LEAD && setup_word[15:0] > o_cfg.rx_reset_lead));
  assign raise_taken = setup && raise && !dec_err;

  // A block rather than an assign, so that simulation follows cfg_r in the function
  always_comb setup_word = (16'(cfg_word(addr)) & ~setup_mask) | (i_pwdata[15:0] & setup_mask);

  // A write to a read-only register, to an unknown address, to DEREG while the
  // previous one waits, or any access while i_rst_n holds the datapath, ends
  // with PSLVERR. So does a RAM window or a statistics command during the
  // sweep, and a raise while the schedule is busy.
  always_comb begin
    if (!i_rst_n) begin
      dec_err = 1'b1;
    end else if (dec_window) begin
      dec_err = i_sweep_busy || (i_pwrite && win_read_only);
    end else begin
      dec_err = !dec_known || (i_pwrite && dec_read_only)
          || (i_pwrite && dec_wr_kind == WR_DEREG && dereg_valid_r && !i_hdereg_ready)
          || (i_pwrite && dec_wr_kind == WR_STATS_CMD && (stats_busy || i_sweep_busy))
          || (raise && i_sched_busy);
    end
  end

  // APB PROTOCOL
  // Flop registers answer in the first access cycle. A RAM window starts the
  // window engine at setup and answers when the engine is done. i_presetn
  // gives up the engine's access, so the engine is idle at every setup.
  assign win_start = setup && dec_window && !dec_err;
  assign win_start_target = win_target;
  assign win_start_write = i_pwrite;
  assign win_start_llid = window_llid(win_target, addr[14:2]);
  assign win_start_wdata = i_pwdata;

  always_ff @(posedge i_clk) begin
    if (!i_presetn) begin
      pready_r       <= 1'b0;
      pslverr_r      <= 1'b0;
      prdata_r       <= '0;
      acc_write_r    <= 1'b0;
      acc_wr_kind_r  <= WR_NONE;
      acc_addr_r     <= '0;
      acc_wdata_r    <= '0;
      acc_strb_r     <= '0;
      acc_win_wait_r <= 1'b0;
    end else if (setup) begin
      acc_write_r   <= i_pwrite;
      acc_wr_kind_r <= (dec_window || dec_err) ? WR_NONE : dec_wr_kind;
      acc_addr_r    <= addr;
      acc_wdata_r   <= i_pwdata;
      acc_strb_r    <= i_pstrb;
      if (dec_window && !dec_err) begin
        acc_win_wait_r <= 1'b1;
      end else begin
        pready_r  <= 1'b1;
        pslverr_r <= dec_err;
        prdata_r  <= (dec_err || i_pwrite) ? '0 : dec_rdata;
      end
    end else if (complete) begin
      pready_r      <= 1'b0;
      pslverr_r     <= 1'b0;
      prdata_r      <= '0;
      acc_wr_kind_r <= WR_NONE;
    end else if (acc_win_wait_r && !i_rst_n) begin
      // The datapath reset cleared the engine, so the access ends in error
      acc_win_wait_r <= 1'b0;
      pready_r       <= 1'b1;
      pslverr_r      <= 1'b1;
    end else if (acc_win_wait_r && win_done) begin
      acc_win_wait_r <= 1'b0;
      pready_r       <= 1'b1;
      prdata_r       <= acc_write_r ? '0 : win_rdata;
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;

  bat_regs_win u_win (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sweep_busy      (i_sweep_busy),
      .i_sweep_addr      (i_sweep_addr),
      .i_abort           (!i_presetn),
      .i_start           (win_start),
      .i_target          (win_target),
      .i_write           (i_pwrite),
      .i_sel             (win_sel),
      .i_llid            (win_start_llid),
      .i_wdata           (i_pwdata),
      .i_cnt             (addr[6:2]),
      .o_done            (win_done),
      .o_rdata           (win_rdata),
      .i_rpt_valid       (i_rpt_valid),
      .i_rpt             (i_rpt),
      .o_rpt_ready       (o_rpt_ready),
      .o_disc_host_valid (o_disc_host_valid),
      .o_disc_host       (o_disc_host),
      .i_disc_host_ack   (i_disc_host_ack),
      .i_disc_host_rdata (i_disc_host_rdata),
      .o_grant_host_valid(o_grant_host_valid),
      .o_grant_host      (o_grant_host),
      .i_grant_host_ack  (i_grant_host_ack),
      .i_grant_host_rdata(i_grant_host_rdata),
      .o_stats_host_valid(o_stats_host_valid),
      .o_stats_host      (o_stats_host),
      .i_stats_host_ack  (i_stats_host_ack),
      .i_stats_host_rdata(i_stats_host_rdata)
  );

  // REGISTER WRITES
  // Writes take effect at the end of the completing access cycle, so the
  // next access already reads the new value.
  assign wr_fire = complete && i_rst_n && acc_write_r && !pslverr_r;
  assign wr_mask = {{8{acc_strb_r[3]}}, {8{acc_strb_r[2]}}, {8{acc_strb_r[1]}}, {8{acc_strb_r[0]}}};

  always_comb begin
    logic [31:0] old_word;
    case (acc_addr_r)
      A_CTRL:       old_word = ctrl_word();
      A_IRQ_ENABLE: old_word = 32'(irq_enable_r);
      default:      old_word = cfg_word(acc_addr_r);
    endcase
    wr_word = (old_word & ~wr_mask) | (acc_wdata_r & wr_mask);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r        <= '0;
      cfg_r               <= '0;
      cfg_r.olt_mac       <= 48'h02BA_0000_0001;
      cfg_r.laser_on      <= 16'd32;
      cfg_r.laser_off     <= 16'd32;
      cfg_r.sync_time     <= 16'd50;
      cfg_r.guard         <= 16'd4;
      cfg_r.win_tol       <= 8'd2;
      cfg_r.bd_tol        <= 4'd4;
      cfg_r.gate_lead     <= 16'd625;
      cfg_r.disc_period   <= 32'd1_000_000;
      cfg_r.disc_len      <= 16'd200;
      cfg_r.onu_timeout   <= 32'd3_125_000;
      cfg_r.ack_len       <= 16'd100;
      cfg_r.rx_reset_lead <= 16'd16;
      cfg_r.us_seed       <= '1;
      cfg_r.dba_cycle     <= 17'd62_500;
      cfg_r.dba_poll      <= 32'd312_500;
      cfg_r.laser_on_1g   <= 16'd32;
      cfg_r.laser_off_1g  <= 16'd32;
      cfg_r.sync_time_1g  <= 16'd54;
    end else if (wr_fire && acc_wr_kind_r == WR_RW) begin
      case (acc_addr_r)
        A_CTRL: begin
          cfg_r.disc_en <= wr_word[0];
          // Without the 1G path every LLID is a 10G one
          if (US1G_EN) begin
            cfg_r.disc_rate <= wr_word[2:1] > DISC_RATE_BOTH ? DISC_RATE_BOTH : wr_word[2:1];
            cfg_r.fec_1g    <= wr_word[3];
          end
        end
        A_IRQ_ENABLE: irq_enable_r <= wr_word[IRQ_N-1:0];
        A_OLT_MAC_LO: cfg_r.olt_mac[31:0] <= wr_word;
        A_OLT_MAC_HI: cfg_r.olt_mac[47:32] <= wr_word[15:0];
        A_LASER_ON: cfg_r.laser_on <= wr_word[15:0];
        A_LASER_OFF: cfg_r.laser_off <= wr_word[15:0];
        A_SYNC_TIME:
        cfg_r.sync_time <= wr_word[15:0] < SYNC_TIME_MIN ? SYNC_TIME_MIN : wr_word[15:0];
        A_GUARD: cfg_r.guard <= wr_word[15:0];
        A_WIN_TOL: cfg_r.win_tol <= wr_word[7:0];
        // Values past the limit would let a delimiter match the sync pattern
        A_BD_TOL: cfg_r.bd_tol <= wr_word[3:0] > BD_TOL_LIMIT ? BD_TOL_LIMIT : wr_word[3:0];
        A_GATE_LEAD: cfg_r.gate_lead <= wr_word[15:0];
        A_DISC_PERIOD: cfg_r.disc_period <= wr_word;
        A_DISC_LEN: cfg_r.disc_len <= wr_word[15:0];
        A_ONU_TIMEOUT: cfg_r.onu_timeout <= wr_word;
        A_ACK_LEN: cfg_r.ack_len <= wr_word[15:0];
        A_RX_RESET_LEAD: cfg_r.rx_reset_lead <= wr_word[15:0];
        A_US_SEED_LO: cfg_r.us_seed[31:0] <= wr_word;
        A_US_SEED_HI: cfg_r.us_seed[SCR_W-1:32] <= wr_word[SCR_W-33:0];
        A_DBA_CYCLE: cfg_r.dba_cycle <= 17'(dba_cycle_clamp(wr_word));
        A_DBA_POLL: cfg_r.dba_poll <= wr_word;
        A_LASER_ON_1G:
        cfg_r.laser_on_1g <= wr_word[15:0] > OVERHEAD_1G_MAX ? OVERHEAD_1G_MAX : wr_word[15:0];
        A_LASER_OFF_1G: cfg_r.laser_off_1g <= wr_word[15:0];
        A_SYNC_TIME_1G: cfg_r.sync_time_1g <= sync_time_1g_clamp(wr_word[15:0]);
        default: ;
      endcase
    end
  end

  // RECEIVER RESET LEAD
  // The lead in use is at least WIN_TOL + 7 TQ, while a read still returns the
  // stored RX_RESET_LEAD. It stays combinational so that a write of either
  // register reaches the other units in the same cycle as the other fields.
  assign reset_lead_min = 16'(cfg_r.win_tol) + RESET_TAIL_TQ;

  always_comb begin
    o_cfg = cfg_r;
    o_cfg.rx_reset_lead = cfg_r.rx_reset_lead < reset_lead_min ? reset_lead_min
        : cfg_r.rx_reset_lead;
    if (!US1G_EN) begin
      o_cfg.disc_rate = '0;
      o_cfg.fec_1g    = 1'b0;
    end
  end

  // PLACEMENT HOLD
  // Requests wait in the two cycles after the setup cycle of a raise, so the
  // first one taken after it is placed with the new value. The hold does not
  // depend on the access completing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_first_r <= 1'b0;
      place_hold_r <= 1'b0;
    end else begin
      hold_first_r <= raise_taken;
      place_hold_r <= raise_taken || hold_first_r;
    end
  end

  assign o_place_hold = place_hold_r;

  // Counter clear pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_clear_r <= 1'b0;
    end else begin
      cnt_clear_r <= wr_fire && acc_wr_kind_r == WR_RW && acc_addr_r == A_CTRL && acc_strb_r[1]
          && acc_wdata_r[8];
    end
  end

  assign o_cnt_clear = cnt_clear_r;

  // INTERRUPT
  // An event in the cycle of a W1C write to its bit wins, so it is not lost.
  always_comb begin
    irq_set                       = '0;
    irq_set[IRQ_REG_DONE]         = i_evt[EV_REG_DONE];
    irq_set[IRQ_DEREG]            = i_evt[EV_DEREG];
    irq_set[IRQ_FEC_BUF_FATAL]    = i_evt[EV_FEC_BUF_FATAL] || i_fatal;
    irq_set[IRQ_DENY]             = i_evt[EV_DENY];
    irq_set[IRQ_GATE_CANCEL]      = i_evt[EV_DS_GATE_CANCEL];
    irq_set[IRQ_BURST_MISSED]     = i_evt[EV_BURST_MISSED];
    irq_set[IRQ_BURST_UNEXPECTED] = i_evt[EV_BURST_UNEXPECTED];
    irq_set[IRQ_HGRANT_OVERFLOW]  = i_evt[EV_HGRANT_OVERFLOW] || hgrant_overflow_r;
    irq_set[IRQ_DBA_OVERLOAD]     = i_dba_overload;
  end

  assign irq_clear = (wr_fire && acc_wr_kind_r == WR_W1C) ? (acc_wdata_r[IRQ_N-1:0]
      & wr_mask[IRQ_N-1:0]) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      fatal_r      <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      fatal_r      <= fatal_r || i_fatal;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // HOST GRANT FIFO
  assign hgrant_push = wr_fire && acc_wr_kind_r == WR_HGRANT && hgrant_fifo_ready;

  bat_fifo #(
      .WIDTH($bits(grant_req_t)),
      .DEPTH(HGRANT_FIFO_DEPTH)
  ) u_hgrant_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(hgrant_push),
      .i_data (grant_req_t'({1'b0, acc_wdata_r[23:16], acc_wdata_r[15:0], acc_wdata_r[31], 1'b0})),
      .o_ready(hgrant_fifo_ready),
      .o_valid(o_hgrant_valid),
      .o_data (o_hgrant),
      .i_ready(i_hgrant_ready),
      .o_level(hgrant_level)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hgrant_overflow_r <= 1'b0;
    end else begin
      hgrant_overflow_r <= wr_fire && acc_wr_kind_r == WR_HGRANT && !hgrant_fifo_ready;
    end
  end

  always_comb begin
    o_evt                     = '0;
    o_evt[EV_HGRANT_OVERFLOW] = hgrant_overflow_r;
  end

  // HOST DEREGISTRATION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dereg_valid_r <= 1'b0;
      dereg_llid_r  <= '0;
    end else if (wr_fire && acc_wr_kind_r == WR_DEREG) begin
      dereg_valid_r <= 1'b1;
      dereg_llid_r  <= acc_wdata_r[LLID_W-1:0];
    end else if (i_hdereg_ready) begin
      dereg_valid_r <= 1'b0;
    end
  end

  assign o_hdereg_valid = dereg_valid_r;
  assign o_hdereg_llid  = dereg_llid_r;

  // STATISTICS COMMAND
  // The command reaches the unit a cycle after the write, so BUSY shows it
  // from the next access on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stats_cmd_valid_r <= 1'b0;
      stats_cmd_r       <= '0;
    end else begin
      stats_cmd_valid_r <= wr_fire && acc_wr_kind_r == WR_STATS_CMD;
      if (wr_fire && acc_wr_kind_r == WR_STATS_CMD) begin
        stats_cmd_r <= '{
            clear_all: acc_wdata_r[9],
            snapshot: acc_wdata_r[8],
            link: acc_wdata_r[LLID_W-1:0]
        };
      end
    end
  end

  assign stats_busy = STATS_EN && (i_stats_status.busy || stats_cmd_valid_r);
  assign o_stats_cmd_valid = stats_cmd_valid_r;
  assign o_stats_cmd = stats_cmd_r;

  // Link of a window address: one word per link in the 1 KiB tables, 128
  // bytes per link in the MIB window. The MIB window starts at 0x4000, so its
  // link is bits [14:7] less 0x80, which flips bit 14.
  function automatic llid_t window_llid(input win_target_e target, input logic [14:2] a);
    return target == WIN_STATS ? {~a[14], a[13:7]} : a[9:2];
  endfunction

  // ALLOCATOR CONFIGURATION WRITES
  // Every LLID_CFG write is passed on in the cycle the window writes its table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cfg_wr_valid <= 1'b0;
    end else begin
      o_cfg_wr_valid <= win_start && win_start_target == WIN_CFG && win_start_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (win_start) begin
      o_cfg_wr.llid <= win_start_llid;
      o_cfg_wr.data <= win_start_wdata & LLID_CFG_FIELDS;
    end
  end

  // CONFIGURATION WORDS
  function automatic logic [31:0] ctrl_word();
    return {28'd0, cfg_r.fec_1g, cfg_r.disc_rate, cfg_r.disc_en};
  endfunction

  function automatic logic [15:0] sync_time_1g_clamp(input logic [15:0] value);
    if (value < SYNC_TIME_1G_MIN) return SYNC_TIME_1G_MIN;
    if (value > OVERHEAD_1G_MAX) return OVERHEAD_1G_MAX;
    return value;
  endfunction

  function automatic logic [31:0] dba_cycle_clamp(input logic [31:0] value);
    if (value < DBA_CYCLE_MIN) return DBA_CYCLE_MIN;
    if (value > DBA_CYCLE_MAX) return DBA_CYCLE_MAX;
    return value;
  endfunction

  function automatic logic cfg_known(input logic [15:0] a);
    case (a)
      A_OLT_MAC_LO, A_OLT_MAC_HI, A_LASER_ON, A_LASER_OFF, A_SYNC_TIME, A_GUARD, A_WIN_TOL,
      A_BD_TOL, A_GATE_LEAD, A_DISC_PERIOD, A_DISC_LEN, A_ONU_TIMEOUT, A_ACK_LEN,
      A_RX_RESET_LEAD, A_US_SEED_LO, A_US_SEED_HI, A_DBA_CYCLE, A_DBA_POLL, A_LASER_ON_1G,
      A_LASER_OFF_1G, A_SYNC_TIME_1G:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] cfg_word(input logic [15:0] a);
    case (a)
      A_OLT_MAC_LO:    return cfg_r.olt_mac[31:0];
      A_OLT_MAC_HI:    return {16'd0, cfg_r.olt_mac[47:32]};
      A_LASER_ON:      return {16'd0, cfg_r.laser_on};
      A_LASER_OFF:     return {16'd0, cfg_r.laser_off};
      A_SYNC_TIME:     return {16'd0, cfg_r.sync_time};
      A_GUARD:         return {16'd0, cfg_r.guard};
      A_WIN_TOL:       return {24'd0, cfg_r.win_tol};
      A_BD_TOL:        return {28'd0, cfg_r.bd_tol};
      A_GATE_LEAD:     return {16'd0, cfg_r.gate_lead};
      A_DISC_PERIOD:   return cfg_r.disc_period;
      A_DISC_LEN:      return {16'd0, cfg_r.disc_len};
      A_ONU_TIMEOUT:   return cfg_r.onu_timeout;
      A_ACK_LEN:       return {16'd0, cfg_r.ack_len};
      A_RX_RESET_LEAD: return {16'd0, cfg_r.rx_reset_lead};
      A_US_SEED_LO:    return cfg_r.us_seed[31:0];
      A_US_SEED_HI:    return {6'd0, cfg_r.us_seed[SCR_W-1:32]};
      A_DBA_CYCLE:     return {15'd0, cfg_r.dba_cycle};
      A_DBA_POLL:      return cfg_r.dba_poll;
      A_LASER_ON_1G:   return {16'd0, cfg_r.laser_on_1g};
      A_LASER_OFF_1G:  return {16'd0, cfg_r.laser_off_1g};
      A_SYNC_TIME_1G:  return {16'd0, cfg_r.sync_time_1g};
      default:         return '0;
    endcase
  endfunction

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [4:0] wait_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_presetn) begin
      wait_count_r <= '0;
    end else if (setup) begin
      wait_count_r <= '0;
    end else if (i_psel && i_penable && !o_pready && wait_count_r != '1) begin
      wait_count_r <= wait_count_r + 1'b1;
    end
  end

  a_pready_bound :
  assert property (@(posedge i_clk) disable iff (!i_presetn) wait_count_r <= 5'(HOST_WAIT_MAX))
  else $error("bat_regs: PREADY low past the wait bound");

  a_penable_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_presetn)
      i_psel && !i_penable |=> i_psel && i_penable)
  else $error("bat_regs: APB setup not followed by an access cycle");

  a_penable_with_psel :
  assert property (@(posedge i_clk) disable iff (!i_presetn) i_penable |-> i_psel)
  else $error("bat_regs: PENABLE without PSEL");

  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_presetn)
      i_presetn && i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(
      {i_paddr, i_pwrite, i_pwdata, i_pstrb}
  ))
  else $error("bat_regs: APB transfer changed while waiting");

  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_presetn) o_pready |-> i_psel && i_penable)
  else $error("bat_regs: PREADY outside an access cycle");

  a_hgrant_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hgrant_level <= 5'(HGRANT_FIFO_DEPTH))
  else $error("bat_regs: host grant FIFO past its depth");

  a_hgrant_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hgrant_push |-> hgrant_fifo_ready)
  else $error("bat_regs: push into a full host grant FIFO");

  a_stats_cmd_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stats_cmd_valid |-> !i_stats_status.busy)
  else $error("bat_regs: statistics command while one is in progress");

  a_dereg_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire && acc_wr_kind_r == WR_DEREG |-> !dereg_valid_r || i_hdereg_ready)
  else $error("bat_regs: DEREG overwrote a waiting request");

  a_raise_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire && acc_wr_kind_r == WR_RW && acc_addr_r == A_WIN_TOL && wr_word[7:0] > cfg_r.win_tol
      |-> $past(
      !i_sched_busy
  ) && o_place_hold)
  else $error("bat_regs: WIN_TOL raised while the schedule was busy");

  a_lead_raise_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire && acc_wr_kind_r == WR_RW && acc_addr_r == A_RX_RESET_LEAD
      && wr_word[15:0] > o_cfg.rx_reset_lead |-> $past(
      !i_sched_busy
  ) && o_place_hold)
  else $error("bat_regs: receiver reset lead raised while the schedule was busy");

  a_hold_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      raise_taken |=> o_place_hold ##1 o_place_hold)
  else $error("bat_regs: placement hold shorter than two cycles");

  if (!US1G_EN) begin : g_no_1g_checks
    a_1g_fields_tied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cfg.disc_rate == '0 && !o_cfg.fec_1g && cfg_r.disc_rate == '0 && !cfg_r.fec_1g)
    else $error("bat_regs: 1G discovery or FEC configured without the 1G path");
  end

  a_1g_clamps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cfg_r.disc_rate <= DISC_RATE_BOTH && cfg_r.laser_on_1g <= OVERHEAD_1G_MAX
      && cfg_r.sync_time_1g <= OVERHEAD_1G_MAX && cfg_r.sync_time_1g >= SYNC_TIME_1G_MIN)
  else $error("bat_regs: a 1G field outside its clamps");

  a_reset_lead_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cfg.rx_reset_lead >= 16'(cfg_r.win_tol) + 16'd7
      && o_cfg.rx_reset_lead >= cfg_r.rx_reset_lead
      && (o_cfg.rx_reset_lead == 16'(cfg_r.win_tol) + 16'd7
      || o_cfg.rx_reset_lead == cfg_r.rx_reset_lead))
  else $error("bat_regs: receiver reset lead in use is not max(RX_RESET_LEAD, WIN_TOL + 7)");
`endif

endmodule
