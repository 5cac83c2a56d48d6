// Discovery timer, reset hold and grant requests of the discovery unit.
module bat_disc_req
  import bat_pkg::*;
#(
    parameter int UNIT_W   = 16,
    parameter int UNIT_LSB = 12,
    parameter int WAIT_MAX = 4
) (
    input logic  i_clk,
    input logic  i_rst_n,
    // Only the discovery, timeout and overhead fields are read, and now in whole TQ
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t  i_cfg,
    input time_t i_now,
    /* verilator lint_on UNUSEDSIGNAL */
    input tq_t   i_timeout,    // ONU_TIMEOUT clamped to 2^27 - 2^14, one cycle behind
    input logic  i_sweep_busy,

    // REGISTRATIONS
    input  logic                   i_alloc,
    output logic                   o_wait_full,
    input  logic                   i_reg_sent_valid,
    // Only the LLID and the flags of a sent REGISTER matter
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_desc_t              i_reg_sent,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [LLID_N-1:0] i_registering,
    input  logic      [LLID_N-1:0] i_llid_rate_1g,
    input  logic      [LLID_N-1:0] i_llid_fec,

    // GRANT REQUESTS
    output logic         o_req_valid,
    output grant_req_t   o_req,
    input  logic         i_req_ready,
    input  logic         i_place_valid,
    // The window start is not needed, only its end
    /* verilator lint_off UNUSEDSIGNAL */
    input  grant_place_t i_place,
    /* verilator lint_on UNUSEDSIGNAL */

    // ACK DEADLINE
    output logic               o_deadline_valid,
    output llid_t              o_deadline_llid,
    output logic  [UNIT_W-1:0] o_deadline,
    input  logic               i_deadline_taken,

    output logic o_disc_hold
);

  localparam int WAIT_W = $clog2(WAIT_MAX + 1);
  localparam tq_t ACK_MARGIN = 32'd1000;  // TQ past the ACK window's end
  // A 1G REGISTER_ACK can wait behind a whole store-and-forward buffer
  localparam tq_t ACK_MARGIN_1G = 32'd3000;
  localparam int SUM_W = 18;  // two 16-bit overheads and a tail
  localparam logic [SUM_W-1:0] LEN_MAX = SUM_W'(16'hFFFF);
  // Line time of the discovery and ACK bursts past their overheads, TQ
  localparam logic [SUM_W-1:0] DISC_TAIL = SUM_W'(7);
  localparam logic [SUM_W-1:0] DISC_TAIL_1G = SUM_W'(51);
  localparam logic [SUM_W-1:0] ACK_TAIL = SUM_W'(11);
  localparam logic [SUM_W-1:0] ACK_TAIL_1G = SUM_W'(84);
  localparam logic [SUM_W-1:0] ACK_TAIL_1G_FEC = SUM_W'(102);

  // RESET HOLD
  logic hold_r;
  logic hold_started_r;
  tq_t hold_start_r;
  tq_t hold_limit;
  tq_t hold_elapsed;
  logic hold_end;

  // ACK REQUEST QUEUE
  logic ack_push;
  logic ack_room;
  logic ack_valid;
  llid_t ack_llid;
  logic ack_pop;
  logic ack_drop;
  logic [$clog2(WAIT_MAX+1)-1:0] ack_level;
  logic [WAIT_W-1:0] wait_count_r;
  logic sent_unused;

  // REQUEST STAGE
  logic req_valid_r;
  grant_req_t req_r;
  logic req_fire;
  logic outstanding_r;
  logic load_ack;
  logic load_disc;
  logic disc_due;
  logic disc_due_r;
  tq_t disc_last_r;
  tq_t disc_elapsed;
  logic deadline_valid_r;
  llid_t deadline_llid_r;
  logic [UNIT_W-1:0] deadline_r;
  tq_t deadline_margin;

  // RATES AND LENGTHS
  logic last_10g_r;  // the last discovery request was for 10G ONUs
  logic disc_rate_1g;
  logic ack_rate_1g;
  logic ack_fec;
  logic [SUM_W-1:0] over_10g;
  logic [SUM_W-1:0] over_1g;
  logic [SUM_W-1:0] disc_floor;
  logic [SUM_W-1:0] disc_floor_1g;
  logic [SUM_W-1:0] ack_floor;
  logic [SUM_W-1:0] ack_floor_1g;
  logic [SUM_W-1:0] disc_least;
  logic [SUM_W-1:0] ack_least;
  logic [15:0] disc_len;
  logic [15:0] ack_len;

  // RESET HOLD
  // Discovery stays closed for the clamped ONU timeout after the sweep, plus
  // the longest one-way delay, because the last GATE sent before the reset
  // can still reach an ONU and restart its timer. The limit stays below
  // 2^27 + 6,400 TQ, so neither it nor the elapsed time wraps.
  assign hold_elapsed = i_now.tq - hold_start_r;
  assign hold_limit = i_timeout + tq_t'(ONU_DELAY_MAX_TQ);
  assign hold_end = hold_r && hold_started_r && !i_sweep_busy && hold_elapsed >= hold_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r         <= 1'b1;
      hold_started_r <= 1'b0;
      hold_start_r   <= '0;
    end else if (!i_sweep_busy) begin
      if (!hold_started_r) begin
        hold_started_r <= 1'b1;
        hold_start_r   <= i_now.tq;
      end else if (hold_end) begin
        hold_r <= 1'b0;
      end
    end
  end

  assign o_disc_hold = hold_r;

  // ACK REQUEST QUEUE
  // Each REGISTER that leaves for a REGISTERING LLID asks for its ACK grant.
  // Registrations are admitted only while fewer than WAIT_MAX are between
  // their REGISTER_REQ and their ACK request, so the queue never overflows.
  assign ack_push = i_reg_sent_valid && i_reg_sent.flags == REG_FLAG_REGISTER
      && i_registering[i_reg_sent.llid];
  assign sent_unused = i_reg_sent_valid && i_reg_sent.flags == REG_FLAG_REGISTER && !ack_push;

  bat_fifo #(
      .WIDTH(LLID_W),
      .DEPTH(WAIT_MAX)
  ) u_ack_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ack_push),
      .i_data (i_reg_sent.llid),
      .o_ready(ack_room),
      .o_valid(ack_valid),
      .o_data (ack_llid),
      .i_ready(ack_pop),
      .o_level(ack_level)
  );

  // An LLID deregistered while it waited gets no grant.
  assign ack_drop = ack_valid && !i_registering[ack_llid];
  assign load_ack = ack_valid && !ack_drop && !req_valid_r && !outstanding_r && !deadline_valid_r;
  assign ack_pop  = ack_drop || load_ack;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_count_r <= '0;
    end else begin
      wait_count_r <= wait_count_r + WAIT_W'(i_alloc) - WAIT_W'(ack_pop) - WAIT_W'(sent_unused);
    end
  end

  assign o_wait_full = wait_count_r == WAIT_W'(WAIT_MAX);

  // DISCOVERY TIMER
  // The time since the last request is compared unsigned, so that every
  // 32-bit period works. It passes every value before it wraps and the flag
  // is sticky, so a due window waits out a clear DISC_EN. The hold sets the
  // flag, so the first window after it comes at once.
  assign disc_elapsed = i_now.tq - disc_last_r;
  assign disc_due = i_cfg.disc_en && !hold_r && disc_due_r;
  assign load_disc = disc_due && !ack_valid && !req_valid_r && !outstanding_r
      && !deadline_valid_r && !i_sweep_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disc_due_r  <= 1'b0;
      disc_last_r <= '0;
    end else if (load_disc) begin
      disc_due_r  <= 1'b0;
      disc_last_r <= i_now.tq;
    end else if (hold_r || disc_elapsed >= i_cfg.disc_period) begin
      disc_due_r <= 1'b1;
    end
  end

  // DISCOVERY RATE
  // With both rates configured the windows alternate, 10G first after reset.
  always_comb begin
    case (i_cfg.disc_rate)
      2'd0:    disc_rate_1g = 1'b0;
      2'd1:    disc_rate_1g = 1'b1;
      default: disc_rate_1g = last_10g_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_10g_r <= 1'b0;
    else if (load_disc) last_10g_r <= !disc_rate_1g;
  end

  // GRANT LENGTHS
  // Each grant is at least its burst overheads plus the line time of the
  // frames it must carry, so no register setting can starve registration.
  // The 1G overheads are clamped to 16,383 TQ each, so their sums fit 16 bits.
  assign ack_rate_1g = i_llid_rate_1g[ack_llid];
  assign ack_fec = i_llid_fec[ack_llid];
  assign over_10g = SUM_W'(i_cfg.laser_on) + SUM_W'(i_cfg.sync_time);
  assign over_1g = SUM_W'(i_cfg.laser_on_1g) + SUM_W'(i_cfg.sync_time_1g);
  assign disc_floor = over_10g + DISC_TAIL;
  assign disc_floor_1g = over_1g + DISC_TAIL_1G;
  assign ack_floor = over_10g + ACK_TAIL;
  assign ack_floor_1g = over_1g + (ack_fec ? ACK_TAIL_1G_FEC : ACK_TAIL_1G);

  assign disc_least = disc_rate_1g ? disc_floor_1g : (disc_floor > LEN_MAX ? LEN_MAX : disc_floor);
  assign ack_least = ack_rate_1g ? ack_floor_1g : (ack_floor > LEN_MAX ? LEN_MAX : ack_floor);
  assign disc_len = SUM_W'(i_cfg.disc_len) < disc_least ? disc_least[15:0] : i_cfg.disc_len;
  assign ack_len = SUM_W'(i_cfg.ack_len) < ack_least ? ack_least[15:0] : i_cfg.ack_len;

  // REQUEST STAGE
  // One request is outstanding at a time, from its offer until bat_grant
  // reports its placement.
  assign req_fire = req_valid_r && i_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r   <= 1'b0;
      req_r         <= '0;
      outstanding_r <= 1'b0;
    end else begin
      if (load_ack) begin
        req_valid_r <= 1'b1;
        req_r.disc <= 1'b0;
        req_r.llid <= ack_llid;
        req_r.len <= ack_len;
        req_r.last <= 1'b1;
        req_r.rate_1g <= 1'b0;
      end else if (load_disc) begin
        req_valid_r <= 1'b1;
        req_r.disc <= 1'b1;
        req_r.llid <= '0;
        req_r.len <= disc_len;
        req_r.last <= 1'b1;
        req_r.rate_1g <= disc_rate_1g;
      end else if (req_fire) begin
        req_valid_r <= 1'b0;
      end

      if (req_fire) outstanding_r <= 1'b1;
      else if (i_place_valid) outstanding_r <= 1'b0;
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // ACK DEADLINE
  assign deadline_margin = i_llid_rate_1g[i_place.llid] ? ACK_MARGIN_1G : ACK_MARGIN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deadline_valid_r <= 1'b0;
      deadline_llid_r  <= '0;
      deadline_r       <= '0;
    end else if (i_place_valid && !i_place.disc) begin
      deadline_valid_r <= 1'b1;
      deadline_llid_r  <= i_place.llid;
      deadline_r       <= UNIT_W'((i_place.stop + deadline_margin) >> UNIT_LSB);
    end else if (i_deadline_taken) begin
      deadline_valid_r <= 1'b0;
    end
  end

  assign o_deadline_valid = deadline_valid_r;
  assign o_deadline_llid = deadline_llid_r;
  assign o_deadline = deadline_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid_r && !i_req_ready |=> req_valid_r && $stable(
      req_r
  ))
  else $error("bat_disc_req: request changed before it was taken");

  a_place_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_place_valid |-> outstanding_r)
  else $error("bat_disc_req: placement without an outstanding request");

  a_place_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_place_valid |-> i_place.disc == req_r.disc && (req_r.disc || i_place.llid == req_r.llid))
  else $error("bat_disc_req: placement does not match the request");

  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wait_count_r <= WAIT_W'(WAIT_MAX) && ack_level <= wait_count_r)
  else $error("bat_disc_req: registrations waiting for an ACK grant past the bound");

  a_ack_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_push |-> ack_room)
  else $error("bat_disc_req: ACK request queue overflow");

  a_disc_len_1g_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_disc && disc_rate_1g |-> disc_floor_1g <= LEN_MAX)
  else $error("bat_disc_req: 1G discovery floor past 16 bits, overheads not clamped");

  a_ack_len_1g_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_ack && ack_rate_1g |-> ack_floor_1g <= LEN_MAX)
  else $error("bat_disc_req: 1G ACK floor past 16 bits, overheads not clamped");

  a_disc_rate_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_disc |-> i_cfg.disc_rate != 2'd3)
  else $error("bat_disc_req: DISC_RATE of 3 reached the discovery unit");

  a_hold_past_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_end |-> hold_elapsed >= tq_t'(ONU_DELAY_MAX_TQ))
  else $error("bat_disc_req: reset hold ended before the one-way delay, limit wrapped");

  a_no_req_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_disc |-> !hold_r)
  else $error("bat_disc_req: discovery requested during the reset hold");
`endif

endmodule
