// Discovery, registration, LLID table, MPCP timeout and deregistration.
module bat_disc
  import bat_pkg::*;
#(
    // LLIDs in the tables, a power of two. Fewer than LLID_N only in proofs.
    parameter int LLIDS = LLID_N
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input cfg_t  i_cfg,
    input time_t i_now,
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    // MPCP MESSAGES
    input  logic      i_msg_valid,
    input  mpcp_msg_t i_msg,
    output logic      o_msg_ready,

    // GRANT REQUESTS
    output logic         o_req_valid,
    output grant_req_t   o_req,
    input  logic         i_req_ready,
    input  logic         i_place_valid,
    input  grant_place_t i_place,
    input  tq_t          i_horizon,
    output logic         o_rtt_wr_valid,
    output rtt_wr_t      o_rtt_wr,

    // REGISTER DESCRIPTORS
    output logic      o_reg_valid,
    output reg_desc_t o_reg,
    input  logic      i_reg_ready,
    input  logic      i_reg_sent_valid,
    input  reg_desc_t i_reg_sent,

    // LLID STATE
    output logic  [LLID_N-1:0] o_llid_registered,
    output logic  [LLID_N-1:0] o_llid_active,
    output logic  [LLID_N-1:0] o_llid_rate_1g,
    output logic  [LLID_N-1:0] o_llid_fec,
    output llid_t              o_last_reg,
    output llid_t              o_last_dereg,
    output logic               o_disc_hold,

    // HOST
    input  logic             i_hdereg_valid,
    input  llid_t            i_hdereg_llid,
    output logic             o_hdereg_ready,
    input  logic             i_host_valid,
    // The windows are read-only, so a host write is answered and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_req_t        i_host,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             o_host_ack,
    output logic      [31:0] o_host_rdata,

    output evt_vec_t o_evt
);

  typedef enum logic [1:0] {
    ST_FREE        = 2'd0,
    ST_REGISTERING = 2'd1,
    ST_REGISTERED  = 2'd2,
    ST_QUARANTINE  = 2'd3
  } llid_state_e;

  // Slots of the four-cycle rotation
  localparam logic [1:0] SLOT_SWEEP = 2'd0;  // sweeper decision, deregister REGISTER push
  localparam logic [1:0] SLOT_MSG = 2'd1;  // one MPCP message
  localparam logic [1:0] SLOT_HOST = 2'd2;  // host read
  localparam logic [1:0] SLOT_READ = 2'd3;  // sweeper read, MAC read, host deregister, release

  // Host window tables
  localparam logic [1:0] SEL_MAC_LO = 2'd0;
  localparam logic [1:0] SEL_MAC_HI = 2'd1;
  localparam logic [1:0] SEL_LAST_SEEN = 2'd2;

  // Last-seen times are localTime[27:12], units of 4,096 TQ.
  localparam int UNIT_W = 16;
  localparam int UNIT_LSB = 12;
  localparam int MAC_W = 48;
  localparam int WAIT_MAX = 4;
  // Beyond this the 16-bit compares would leave half their range.
  localparam tq_t TIMEOUT_MAX = 32'h07FF_C000;

  typedef logic [UNIT_W-1:0] unit_t;

  localparam int TABLE_W = $clog2(LLIDS);
  localparam int LEVEL_W = $clog2(LLIDS + 1);

  // LLID STATE
  llid_state_e                                state_r                                  [LLIDS];
  logic                                       state_we;
  llid_t                                      state_wllid;
  llid_state_e                                state_wdata;
  logic                                       release_fire;
  logic        [                  LLID_N-1:0] registering;
  logic        [                  LLID_N-1:0] registered_state;
  logic        [                   LLIDS-1:0] active_r;  // state decodes kept in flops
  logic        [                   LLIDS-1:0] registered_r;
  logic        [                   LLIDS-1:0] rate_1g_r;
  logic        [                   LLIDS-1:0] fec_r;
  logic                                       alloc_fec;
  logic        [                         1:0] slot_r;

  // TIME
  unit_t                                      now_unit;
  tq_t                                        timeout_r;
  tq_t                                        quar_delay;
  unit_t                                      timeout_units;
  unit_t                                      release_unit;

  // RAMS
  logic                                       ls_en;
  logic                                       ls_we;
  llid_t                                      ls_addr;
  unit_t                                      ls_wdata;
  unit_t                                      ls_rdata;
  logic                                       mac_en;
  logic                                       mac_we;
  llid_t                                      mac_addr;
  logic        [                   MAC_W-1:0] mac_wdata;
  logic        [                   MAC_W-1:0] mac_rdata;

  // FREE LIST
  logic                                       free_push;
  llid_t                                      free_push_llid;
  logic                                       free_valid;
  llid_t                                      free_head;
  logic                                       free_pop;
  logic        [                 LEVEL_W-1:0] free_level;

  // QUARANTINE
  logic                                       dereg_fire;
  llid_t                                      dereg_llid;
  logic                                       build_valid;
  llid_t                                      build_llid;
  logic                                       build_done;
  logic                                       quar_head_valid;
  llid_t                                      quar_head_llid;
  unit_t                                      quar_head_release;

  // REGISTER FIFO
  logic                                       reg_push;
  reg_desc_t                                  reg_push_desc;
  logic                                       reg_room;
  // Levels of the message and REGISTER FIFOs are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(MSG_FIFO_DEPTH+1)-1:0] msg_level;
  logic        [$clog2(REG_FIFO_DEPTH+1)-1:0] reg_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       free_room;

  // MESSAGE FIFO
  logic                                       msg_room;
  logic                                       msg_valid;
  // The REPORT's queue length goes to the report table, not here
  /* verilator lint_off UNUSEDSIGNAL */
  mpcp_msg_t                                  msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       msg_pop;
  llid_state_e                                msg_state;
  logic                                       msg_alloc;
  logic                                       msg_deny;
  logic                                       msg_refresh;
  logic                                       msg_ack_ok;
  logic                                       msg_dereg;
  logic                                       msg_stall;
  logic                                       wait_full;

  // SWEEPER AND READS
  logic        [                 TABLE_W-1:0] sweep_ptr_r;
  logic                                       sweep_rd_r;
  llid_t                                      sweep_llid_r;
  llid_state_e                                sweep_state;
  unit_t                                      sweep_age;
  logic                                       sweep_dereg;
  logic                                       build_rd_r;
  llid_t                                      build_llid_r;
  logic                                       host_rd_r;
  logic        [                         1:0] host_sel_r;
  llid_state_e                                host_state_r;
  logic                                       host_rate_1g_r;
  logic                                       host_fec_r;
  logic                                       hdereg_fire;

  // ACK DEADLINE
  logic                                       deadline_valid;
  llid_t                                      deadline_llid;
  unit_t                                      deadline;
  logic                                       deadline_write;

  // EVENTS
  logic                                       ev_reg_done;
  logic                                       ev_deny;
  evt_vec_t                                   evt_r;
  logic                                       rtt_wr_valid_r;
  rtt_wr_t                                    rtt_wr_r;
  llid_t                                      last_reg_r;
  llid_t                                      last_dereg_r;

  // SLOT ROTATION
  // The rotation is held at slot 0 through the sweep, so that it starts there
  // in the first cycle after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sweep_busy) slot_r <= SLOT_SWEEP;
    else slot_r <= slot_r + 1'b1;
  end

  // TIME
  assign now_unit = i_now.tq[UNIT_LSB+:UNIT_W];
  // The clamped timeout is registered to keep its compare off the sweeper
  // decision. It follows a write one cycle later.
  always_ff @(posedge i_clk) begin
    timeout_r <= i_cfg.onu_timeout > TIMEOUT_MAX ? TIMEOUT_MAX : i_cfg.onu_timeout;
  end

  assign timeout_units = unit_t'(timeout_r >> UNIT_LSB);
  // A GATE sent just before the deregistration restarts the ONU's timer when it
  // lands, so quarantine also covers the longest one-way delay.
  assign quar_delay = (i_horizon > timeout_r ? (i_horizon > TIMEOUT_MAX ? TIMEOUT_MAX : i_horizon)
      : timeout_r) + tq_t'(ONU_DELAY_MAX_TQ);
  assign release_unit = unit_t'((i_now.tq + quar_delay) >> UNIT_LSB) + 1'b1;

  // MESSAGE FIFO
  bat_fifo #(
      .WIDTH($bits(mpcp_msg_t)),
      .DEPTH(MSG_FIFO_DEPTH),
      .OVERFLOW_CHECK(1'b0)
  ) u_msg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_msg_valid && i_rst_n),
      .i_data (i_msg),
      .o_ready(msg_room),
      .o_valid(msg_valid),
      .o_data (msg),
      .i_ready(msg_pop),
      .o_level(msg_level)
  );

  // MESSAGE DECODE (slot 1)
  assign msg_state = state_r[msg.llid];

  always_comb begin
    msg_alloc   = 1'b0;
    msg_deny    = 1'b0;
    msg_refresh = 1'b0;
    msg_ack_ok  = 1'b0;
    msg_dereg   = 1'b0;
    msg_stall   = 1'b0;

    case (msg.kind)
      MSG_REPORT: msg_refresh = msg_state == ST_REGISTERED;

      MSG_REG_REQ: begin
        if (msg.disc) begin
          // A request during the reset hold is dropped without a REGISTER.
          if (msg.flags == REQ_FLAG_REGISTER && !o_disc_hold) begin
            msg_stall = !reg_room || (free_valid && wait_full);
            msg_alloc = free_valid && !msg_stall;
            msg_deny  = !free_valid && !msg_stall;
          end
        end else if (msg.flags == REQ_FLAG_DEREGISTER) begin
          msg_dereg = msg_state == ST_REGISTERING || msg_state == ST_REGISTERED;
        end else if (msg.flags == REQ_FLAG_REGISTER) begin
          msg_refresh = msg_state == ST_REGISTERED;
        end
      end

      MSG_REG_ACK: begin
        if (!msg.disc && msg_state == ST_REGISTERING) begin
          msg_ack_ok = msg.flags == ACK_FLAG_ACK && msg.port == {8'h00, msg.llid};
          msg_dereg  = !msg_ack_ok;
        end
      end

      default: ;
    endcase
  end

  // No message is taken while the unit is in reset
  assign o_msg_ready = msg_room && i_rst_n;
  assign msg_pop = msg_valid && slot_r == SLOT_MSG && !msg_stall;

  // FREE LIST
  // The sweep after reset fills it with every LLID in order.
  assign free_push = i_sweep_busy || release_fire;
  assign free_push_llid = i_sweep_busy ? i_sweep_addr : quar_head_llid;
  assign free_pop = msg_pop && msg_alloc;

  bat_fifo #(
      .WIDTH(LLID_W),
      .DEPTH(LLIDS)
  ) u_free_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(free_push),
      .i_data (free_push_llid),
      .o_ready(free_room),
      .o_valid(free_valid),
      .o_data (free_head),
      .i_ready(free_pop),
      .o_level(free_level)
  );

  // SWEEPER (read in slot 3, decision in slot 0)
  assign sweep_state = state_r[sweep_llid_r];
  assign sweep_age   = now_unit - ls_rdata;

  always_comb begin
    sweep_dereg = 1'b0;
    if (sweep_rd_r && slot_r == SLOT_SWEEP) begin
      if (sweep_state == ST_REGISTERED) sweep_dereg = sweep_age > timeout_units + 1'b1;
      else if (sweep_state == ST_REGISTERING) sweep_dereg = $signed(sweep_age) > 0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_ptr_r  <= '0;
      sweep_rd_r   <= 1'b0;
      sweep_llid_r <= '0;
    end else begin
      sweep_rd_r <= slot_r == SLOT_READ && !i_sweep_busy;
      if (slot_r == SLOT_READ && !i_sweep_busy) begin
        sweep_llid_r <= llid_t'(sweep_ptr_r);
        sweep_ptr_r  <= sweep_ptr_r + 1'b1;
      end
    end
  end

  // HOST
  assign hdereg_fire = i_hdereg_valid && o_hdereg_ready
      && (state_r[i_hdereg_llid] == ST_REGISTERING || state_r[i_hdereg_llid] == ST_REGISTERED);
  assign o_hdereg_ready = slot_r == SLOT_READ && !i_sweep_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_rd_r      <= 1'b0;
      host_sel_r     <= '0;
      host_state_r   <= ST_FREE;
      host_rate_1g_r <= 1'b0;
      host_fec_r     <= 1'b0;
    end else begin
      host_rd_r <= i_host_valid && slot_r == SLOT_HOST && !i_sweep_busy;
      if (slot_r == SLOT_HOST) begin
        host_sel_r     <= i_host.sel;
        host_state_r   <= state_r[i_host.llid];
        host_rate_1g_r <= rate_1g_r[i_host.llid];
        host_fec_r     <= fec_r[i_host.llid];
      end
    end
  end

  always_comb begin
    case (host_sel_r)
      SEL_MAC_LO:    o_host_rdata = mac_rdata[31:0];
      SEL_MAC_HI:    o_host_rdata = {16'h0000, mac_rdata[MAC_W-1:32]};
      SEL_LAST_SEEN: o_host_rdata = {16'h0000, ls_rdata};
      default:       o_host_rdata = {28'd0, host_fec_r, host_rate_1g_r, host_state_r};
    endcase
  end

  assign o_host_ack = host_rd_r;

  // DEREGISTRATION
  // At most one source per slot: the sweeper in slot 0, a message in slot 1
  // and the host in slot 3.
  assign dereg_fire = sweep_dereg || (msg_pop && msg_dereg) || hdereg_fire;
  assign dereg_llid = sweep_dereg ? sweep_llid_r : (slot_r == SLOT_MSG ? msg.llid : i_hdereg_llid);

  bat_disc_quar #(
      .LLIDS (LLIDS),
      .UNIT_W(UNIT_W)
  ) u_quar (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (dereg_fire),
      .i_push_llid   (dereg_llid),
      .i_push_release(release_unit),
      .o_build_valid (build_valid),
      .o_build_llid  (build_llid),
      .i_build_done  (build_done),
      .o_head_valid  (quar_head_valid),
      .o_head_llid   (quar_head_llid),
      .o_head_release(quar_head_release),
      .i_pop         (release_fire)
  );

  // MAC read in slot 3, REGISTER push in slot 0. Room is checked at the read,
  // and nothing else pushes in between.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_rd_r   <= 1'b0;
      build_llid_r <= '0;
    end else begin
      build_rd_r <= slot_r == SLOT_READ && !i_sweep_busy && build_valid && reg_room;
      if (slot_r == SLOT_READ) build_llid_r <= build_llid;
    end
  end

  assign build_done = build_rd_r;

  // RELEASE (slot 3)
  assign release_fire = slot_r == SLOT_READ && !i_sweep_busy && quar_head_valid && $signed(
      now_unit - quar_head_release
  ) >= 0;

  // LLID STATE
  always_comb begin
    state_we    = 1'b0;
    state_wllid = msg.llid;
    state_wdata = ST_FREE;
    if (dereg_fire) begin
      state_we    = 1'b1;
      state_wllid = dereg_llid;
      state_wdata = ST_QUARANTINE;
    end else if (msg_pop && msg_alloc) begin
      state_we    = 1'b1;
      state_wllid = free_head;
      state_wdata = ST_REGISTERING;
    end else if (msg_pop && msg_ack_ok) begin
      state_we    = 1'b1;
      state_wllid = msg.llid;
      state_wdata = ST_REGISTERED;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < LLIDS; i++) state_r[i] <= ST_FREE;
    end else begin
      if (state_we) state_r[state_wllid] <= state_wdata;
      if (release_fire) state_r[quar_head_llid] <= ST_FREE;
    end
  end

  // The state outputs reach other units through long paths, so they leave
  // from copies of the decode kept in flops and not from a decode of state_r.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= '0;
      registered_r <= '0;
    end else begin
      if (state_we) begin
        active_r[state_wllid]     <= state_wdata == ST_REGISTERING || state_wdata == ST_REGISTERED;
        registered_r[state_wllid] <= state_wdata == ST_REGISTERED;
      end
      if (release_fire) begin
        active_r[quar_head_llid]     <= 1'b0;
        registered_r[quar_head_llid] <= 1'b0;
      end
    end
  end

  for (genvar i = 0; i < LLID_N; i++) begin : g_state_out
    if (i < LLIDS) begin : g_table
      assign o_llid_registered[i] = registered_r[i];
      assign o_llid_active[i] = active_r[i];
      assign registering[i] = state_r[i] == ST_REGISTERING;
      assign registered_state[i] = state_r[i] == ST_REGISTERED;
      assign o_llid_rate_1g[i] = rate_1g_r[i];
      assign o_llid_fec[i] = fec_r[i];
    end else begin : g_none
      assign o_llid_registered[i] = 1'b0;
      assign o_llid_active[i] = 1'b0;
      assign registering[i] = 1'b0;
      assign registered_state[i] = 1'b0;
      assign o_llid_rate_1g[i] = 1'b0;
      assign o_llid_fec[i] = 1'b0;
    end
  end

  // RATE AND FEC
  // Written with the state, so that no reader sees a new state with old bits.
  // They hold through REGISTERED and QUARANTINE and clear on release.
  assign alloc_fec = msg.rate_1g && i_cfg.fec_1g;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_1g_r <= '0;
      fec_r     <= '0;
    end else begin
      if (msg_pop && msg_alloc) begin
        rate_1g_r[free_head] <= msg.rate_1g;
        fec_r[free_head]     <= alloc_fec;
      end
      if (release_fire) begin
        rate_1g_r[quar_head_llid] <= 1'b0;
        fec_r[quar_head_llid]     <= 1'b0;
      end
    end
  end

  // LAST-SEEN RAM
  assign deadline_write = slot_r == SLOT_SWEEP && deadline_valid
      && state_r[deadline_llid] == ST_REGISTERING;

  always_comb begin
    ls_en    = 1'b0;
    ls_we    = 1'b0;
    ls_addr  = llid_t'(sweep_ptr_r);
    ls_wdata = now_unit;
    if (!i_rst_n) begin
      ls_en = 1'b0;
    end else if (i_sweep_busy) begin
      ls_en    = 1'b1;
      ls_we    = 1'b1;
      ls_addr  = i_sweep_addr;
      ls_wdata = '0;
    end else begin
      case (slot_r)
        SLOT_SWEEP: begin
          ls_en    = deadline_write;
          ls_we    = 1'b1;
          ls_addr  = deadline_llid;
          ls_wdata = deadline;
        end
        SLOT_MSG: begin
          ls_en = msg_pop && (msg_refresh || msg_alloc || msg_ack_ok);
          ls_we = 1'b1;
          if (msg_alloc) begin
            ls_addr  = free_head;
            ls_wdata = now_unit + timeout_units + unit_t'(2);
          end else begin
            ls_addr = msg.llid;
          end
        end
        SLOT_HOST: begin
          ls_en   = i_host_valid && i_host.sel == SEL_LAST_SEEN;
          ls_addr = i_host.llid;
        end
        default: ls_en = 1'b1;
      endcase
    end
  end

  bat_ram_1p #(
      .DEPTH(LLIDS),
      .WIDTH(UNIT_W)
  ) u_last_seen (
      .i_clk  (i_clk),
      .i_en   (ls_en),
      .i_we   (ls_we),
      .i_addr (ls_addr[TABLE_W-1:0]),
      .i_wdata(ls_wdata),
      .o_rdata(ls_rdata)
  );

  // ONU MAC RAM
  always_comb begin
    mac_en    = 1'b0;
    mac_we    = 1'b0;
    mac_addr  = build_llid;
    mac_wdata = msg.mac;
    if (!i_rst_n) begin
      mac_en = 1'b0;
    end else if (i_sweep_busy) begin
      mac_en    = 1'b1;
      mac_we    = 1'b1;
      mac_addr  = i_sweep_addr;
      mac_wdata = '0;
    end else begin
      case (slot_r)
        SLOT_MSG: begin
          mac_en   = msg_pop && msg_alloc;
          mac_we   = 1'b1;
          mac_addr = free_head;
        end
        SLOT_HOST: begin
          mac_en   = i_host_valid && (i_host.sel == SEL_MAC_LO || i_host.sel == SEL_MAC_HI);
          mac_addr = i_host.llid;
        end
        SLOT_READ: mac_en = build_valid && reg_room;
        default:   mac_en = 1'b0;
      endcase
    end
  end

  bat_ram_1p #(
      .DEPTH(LLIDS),
      .WIDTH(MAC_W)
  ) u_onu_mac (
      .i_clk  (i_clk),
      .i_en   (mac_en),
      .i_we   (mac_we),
      .i_addr (mac_addr[TABLE_W-1:0]),
      .i_wdata(mac_wdata),
      .o_rdata(mac_rdata)
  );

  // REGISTER FIFO
  // Deregister REGISTERs are pushed in slot 0, REGISTERs and denials in slot 1.
  always_comb begin
    reg_push = 1'b0;
    reg_push_desc = '0;
    if (build_rd_r) begin
      reg_push              = 1'b1;
      reg_push_desc.mac     = mac_rdata;
      reg_push_desc.llid    = build_llid_r;
      reg_push_desc.flags   = REG_FLAG_DEREGISTER;
      reg_push_desc.pending = '0;
      reg_push_desc.rate_1g = rate_1g_r[build_llid_r];
      reg_push_desc.fec     = fec_r[build_llid_r];
    end else if (msg_pop && (msg_alloc || msg_deny)) begin
      reg_push              = 1'b1;
      reg_push_desc.mac     = msg.mac;
      reg_push_desc.llid    = msg_alloc ? free_head : '0;
      reg_push_desc.flags   = msg_alloc ? REG_FLAG_REGISTER : REG_FLAG_DENY;
      reg_push_desc.pending = msg.pending;
      // A deny goes at the rate of the window the request came in
      reg_push_desc.rate_1g = msg.rate_1g;
      reg_push_desc.fec     = msg_alloc && alloc_fec;
    end
  end

  bat_fifo #(
      .WIDTH($bits(reg_desc_t)),
      .DEPTH(REG_FIFO_DEPTH)
  ) u_reg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(reg_push),
      .i_data (reg_push_desc),
      .o_ready(reg_room),
      .o_valid(o_reg_valid),
      .o_data (o_reg),
      .i_ready(i_reg_ready),
      .o_level(reg_level)
  );

  // GRANT REQUESTS AND RESET HOLD
  bat_disc_req #(
      .UNIT_W  (UNIT_W),
      .UNIT_LSB(UNIT_LSB),
      .WAIT_MAX(WAIT_MAX)
  ) u_req (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_now           (i_now),
      .i_timeout       (timeout_r),
      .i_sweep_busy    (i_sweep_busy),
      .i_alloc         (free_pop),
      .o_wait_full     (wait_full),
      .i_reg_sent_valid(i_reg_sent_valid),
      .i_reg_sent      (i_reg_sent),
      .i_registering   (registering),
      .i_llid_rate_1g  (o_llid_rate_1g),
      .i_llid_fec      (o_llid_fec),
      .o_req_valid     (o_req_valid),
      .o_req           (o_req),
      .i_req_ready     (i_req_ready),
      .i_place_valid   (i_place_valid),
      .i_place         (i_place),
      .o_deadline_valid(deadline_valid),
      .o_deadline_llid (deadline_llid),
      .o_deadline      (deadline),
      .i_deadline_taken(slot_r == SLOT_SWEEP && !i_sweep_busy),
      .o_disc_hold     (o_disc_hold)
  );

  // EVENTS AND OUTPUT REGISTERS
  assign ev_reg_done = msg_pop && msg_ack_ok;
  assign ev_deny = msg_pop && msg_deny;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r          <= '0;
      rtt_wr_valid_r <= 1'b0;
      rtt_wr_r       <= '0;
      last_reg_r     <= '0;
      last_dereg_r   <= '0;
    end else begin
      evt_r              <= '0;
      evt_r[EV_REG_DONE] <= ev_reg_done;
      evt_r[EV_DEREG]    <= dereg_fire;
      evt_r[EV_DENY]     <= ev_deny;

      rtt_wr_valid_r     <= msg_pop && (msg_refresh || msg_alloc || msg_ack_ok);
      rtt_wr_r.llid      <= msg_alloc ? free_head : msg.llid;
      rtt_wr_r.rtt       <= msg.rtt;

      if (ev_reg_done) last_reg_r <= msg.llid;
      if (dereg_fire) last_dereg_r <= dereg_llid;
    end
  end

  assign o_evt = evt_r;
  assign o_rtt_wr_valid = rtt_wr_valid_r;
  assign o_rtt_wr = rtt_wr_r;
  assign o_last_reg = last_reg_r;
  assign o_last_dereg = last_dereg_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [LEVEL_W-1:0] free_count;
  logic [LEVEL_W-1:0] quar_count;
  logic [LLIDS-1:0] free_mask;
  logic [2:0] host_wait_r;

  always_comb begin
    free_count = '0;
    quar_count = '0;
    for (int i = 0; i < LLIDS; i++) begin
      free_count += LEVEL_W'(state_r[i] == ST_FREE);
      quar_count += LEVEL_W'(state_r[i] == ST_QUARANTINE);
      free_mask[i] = state_r[i] == ST_FREE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_host_valid || o_host_ack) host_wait_r <= '0;
    else host_wait_r <= host_wait_r + 1'b1;
  end

  a_free_list_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_sweep_busy |-> free_level == free_count)
  else $error("bat_disc: free list and FREE LLIDs disagree");

  for (genvar i = 0; i < LLIDS; i++) begin : g_state_copy
    a_state_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        active_r[i] == (registering[i] || registered_state[i])
        && registered_r[i] == registered_state[i])
    else $error("bat_disc: state output flops disagree with the LLID state");
  end

  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_push |-> free_room)
  else $error("bat_disc: free list overflow");

  a_free_head_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_pop |-> state_r[free_head] == ST_FREE)
  else $error("bat_disc: free list hands out an LLID that is not FREE");

  a_quar_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_quar.count_r == quar_count)
  else $error("bat_disc: quarantine FIFO and QUARANTINE LLIDs disagree");

  a_release_quarantined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_fire |-> state_r[quar_head_llid] == ST_QUARANTINE)
  else $error("bat_disc: release of an LLID not in quarantine");

  a_dereg_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dereg_fire |-> state_r[dereg_llid] == ST_REGISTERING
      || state_r[dereg_llid] == ST_REGISTERED)
  else $error("bat_disc: deregistration of an LLID that is not live");

  a_one_dereg_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {sweep_dereg, msg_pop && msg_dereg, hdereg_fire}
  ))
  else $error("bat_disc: two deregistrations in one cycle");

  a_state_ports_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_we && release_fire |-> state_wllid != quar_head_llid)
  else $error("bat_disc: state change and release meet on one LLID");

  a_reg_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reg_push |-> reg_room)
  else $error("bat_disc: REGISTER FIFO overflow");

  a_reg_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reg_valid && !i_reg_ready |=> o_reg_valid && $stable(
      o_reg
  ))
  else $error("bat_disc: REGISTER descriptor changed before it was taken");

  a_msg_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_valid |-> !$isunknown(i_msg.kind))
  else $error("bat_disc: MPCP message kind unknown");

  a_host_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_wait_r <= 3'd4)
  else $error("bat_disc: host read waited past its bound");

  a_host_not_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_busy |-> !i_host_valid)
  else $error("bat_disc: host request during the sweep");

  a_sweep_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_rd_r && slot_r == SLOT_SWEEP |-> !$isunknown(
      ls_rdata
  ))
  else $error("bat_disc: sweeper read data unknown");

  a_build_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) build_rd_r |-> !$isunknown(mac_rdata))
  else $error("bat_disc: deregister REGISTER MAC unknown");

  a_host_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_host_ack |-> !$isunknown(o_host_rdata))
  else $error("bat_disc: host read data unknown");

  a_rate_with_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((rate_1g_r | fec_r) & free_mask) == '0)
  else $error("bat_disc: a FREE LLID keeps its rate or FEC bit");

  a_fec_1g_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fec_r & ~rate_1g_r) == '0)
  else $error("bat_disc: FEC bit set on a 10G LLID");

  a_no_alloc_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_pop |-> !o_disc_hold)
  else $error("bat_disc: LLID handed out during the reset hold");
`endif

endmodule
