// MPCP frame builder: REGISTER before GATE, frame and FCS built ahead of the start.
module bat_ds_mac_mpcp
  import bat_pkg::*;
  import bat_ds_mac_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t               i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input time_t              i_now,
    input logic  [LLID_N-1:0] i_llid_active,

    // Descriptors
    input  logic       i_reg_valid,
    input  reg_desc_t  i_reg,
    output logic       o_reg_ready,
    input  logic       i_gate_valid,
    input  gate_desc_t i_gate,
    output logic       o_gate_ready,
    output logic       o_gate_done_valid,
    output gate_done_t o_gate_done,

    // Candidate to the scheduler
    output logic        o_cand_valid,
    output logic        o_cand_reg,
    output logic        o_cand_cancel,
    output logic [15:0] o_cand_llid,
    input  logic        i_take,

    // Frame taken, held while its beats are read
    output logic      [8*MPCP_BYTES-1:0] o_frame,
    output logic      [            31:0] o_fcs,
    output tq_t                          o_ts,
    output reg_desc_t                    o_reg_taken,

    output evt_vec_t o_evt
);

  // The timestamp is taken one cycle ahead of the take, TX_LAT cycles before
  // the /S/ block leaves.
  localparam int AHEAD_FIFTHS = (TX_LAT + 1) * FIFTHS_PER_CYCLE;
  localparam tq_t AHEAD_TQ = tq_t'(AHEAD_FIFTHS / 5);
  localparam fifth_t AHEAD_FIFTH = fifth_t'(AHEAD_FIFTHS % 5);
  // Beats 0 to 2 are read in the three cycles after the take. Beat 3 holds
  // only pad, so the next descriptor loads while it is read and can win the
  // very next frame boundary.
  localparam logic [2:0] HOLD_CYCLES = 3'd3;
  localparam int TS_PAD_BYTES = MPCP_BYTES - MPCP_TS_OFFSET - 4;

  typedef struct packed {
    logic        is_reg;
    reg_desc_t   reg_desc;
    gate_desc_t  gate;
    logic [47:0] olt_mac;
    logic [15:0] sync_time;
    logic [15:0] laser_on;
    logic [15:0] laser_off;
  } cand_t;

  // FRAME LAYOUT
  function automatic logic [8*MPCP_BYTES-1:0] frame_bytes(input cand_t c);
    logic [MPCP_BYTES-1:0][7:0] b;
    logic [47:0] da;
    b  = '0;
    da = c.is_reg ? c.reg_desc.mac : MPCP_DA;
    for (int i = 0; i < 6; i++) begin
      b[i]   = da[47-8*i-:8];
      b[6+i] = c.olt_mac[47-8*i-:8];
    end
    b[12] = ETHERTYPE_MPCP[15:8];
    b[13] = ETHERTYPE_MPCP[7:0];
    if (c.is_reg) begin
      b[14] = OPC_REGISTER[15:8];
      b[15] = OPC_REGISTER[7:0];
      b[21] = c.reg_desc.llid;
      b[22] = c.reg_desc.flags;
      b[23] = c.sync_time[15:8];
      b[24] = c.sync_time[7:0];
      b[25] = c.reg_desc.pending;
      b[26] = c.laser_on[15:8];
      b[27] = c.laser_on[7:0];
      b[28] = c.laser_off[15:8];
      b[29] = c.laser_off[7:0];
      b[30] = {7'd0, c.reg_desc.flags == REG_FLAG_REGISTER && c.reg_desc.fec};
    end else begin
      b[14] = OPC_GATE[15:8];
      b[15] = OPC_GATE[7:0];
      b[20] = {3'b0, c.gate.disc && c.gate.rate_1g, c.gate.disc, c.gate.count};
      for (int g = 0; g < GATE_GRANTS_MAX; g++) begin
        if (g < int'(c.gate.count) && (g == 0 || !c.gate.disc)) begin
          for (int i = 0; i < 4; i++) b[21+6*g+i] = c.gate.grants[g].start[31-8*i-:8];
          b[25+6*g] = c.gate.grants[g].len[15:8];
          b[26+6*g] = c.gate.grants[g].len[7:0];
        end
      end
      if (c.gate.disc) begin
        b[27] = c.sync_time[15:8];
        b[28] = c.sync_time[7:0];
      end
    end
    return b;
  endfunction

  cand_t cand_r;
  cand_t cand_in;
  logic rate_1g_in;
  logic loaded_r;
  logic fresh_r;
  logic reg_seen_r;
  logic [2:0] hold_r;
  logic load;
  logic take_sent;
  logic [31:0] fcs_base;
  logic [31:0] fcs_base_r;
  logic [31:0] ts_delta;
  tq_t ts_next;
  tq_t ts_r;
  tq_t start_less_lead_r;  // first grant start of the candidate, less GATE_LEAD
  logic late_r;
  logic inactive_r;
  tq_t ts_out_r;
  logic [31:0] fcs_out_r;
  reg_desc_t reg_taken_r;
  logic gate_done_valid_r;
  gate_done_t gate_done_r;
  evt_vec_t evt_r;

  // SELECTION
  // A REGISTER replaces a GATE that is waiting. Nothing loads while a taken
  // frame is still being read.
  assign load = (i_reg_valid || i_gate_valid) && (!loaded_r || (!cand_r.is_reg && i_reg_valid))
      && !i_take && hold_r <= 3'd1;
  assign take_sent = i_take && !o_cand_cancel;

  // The overheads of the frame's upstream rate are picked as it loads
  assign rate_1g_in = i_reg_valid ? i_reg.rate_1g : i_gate.disc && i_gate.rate_1g;

  always_comb begin
    cand_in.is_reg    = i_reg_valid;
    cand_in.reg_desc  = i_reg;
    cand_in.gate      = i_gate;
    cand_in.olt_mac   = i_cfg.olt_mac;
    cand_in.sync_time = rate_1g_in ? i_cfg.sync_time_1g : i_cfg.sync_time;
    cand_in.laser_on  = rate_1g_in ? i_cfg.laser_on_1g : i_cfg.laser_on;
    cand_in.laser_off = rate_1g_in ? i_cfg.laser_off_1g : i_cfg.laser_off;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= 1'b0;
      fresh_r <= 1'b0;
      reg_seen_r <= 1'b0;
      hold_r <= '0;
    end else begin
      if (load) loaded_r <= 1'b1;
      else if (i_take) loaded_r <= 1'b0;
      fresh_r <= load;
      reg_seen_r <= i_reg_valid;
      if (take_sent) hold_r <= HOLD_CYCLES;
      else if (hold_r != '0) hold_r <= hold_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) cand_r <= cand_in;
  end

  // FCS AND GATE CHECKS
  bat_ds_mac_crc #(
      .BYTES(MPCP_BYTES)
  ) u_fcs_base (
      .i_crc (32'hFFFF_FFFF),
      .i_data(frame_bytes(cand_r)),
      .o_crc (fcs_base)
  );

  // The timestamp changes the FCS by a linear term, added once it is known.
  bat_ds_mac_crc #(
      .BYTES(MPCP_BYTES - MPCP_TS_OFFSET)
  ) u_fcs_ts (
      .i_crc (32'h0),
      .i_data({(8 * TS_PAD_BYTES)'(0), ts_r[7:0], ts_r[15:8], ts_r[23:16], ts_r[31:24]}),
      .o_crc (ts_delta)
  );

  assign ts_next = time_round(time_add(i_now, AHEAD_TQ, AHEAD_FIFTH));

  // The lead comes off the grant start as the candidate loads, so the late
  // check is a single compare with the timestamp. A GATE_LEAD write reaches
  // the check one cycle later than it would otherwise.
  always_ff @(posedge i_clk) begin
    start_less_lead_r <= (load ? i_gate.grants[0].start : cand_r.gate.grants[0].start)
        - tq_t'(i_cfg.gate_lead);
  end

  always_ff @(posedge i_clk) begin
    fcs_base_r <= ~fcs_base;
    ts_r <= ts_next;
    late_r <= tq_before(start_less_lead_r, ts_next);
    inactive_r <= !cand_r.gate.disc && !i_llid_active[cand_r.gate.llid];
    if (take_sent) begin
      ts_out_r    <= ts_r;
      fcs_out_r   <= fcs_base_r ^ ts_delta;
      reg_taken_r <= cand_r.reg_desc;
    end
  end

  // A REGISTER seen last cycle holds back a waiting GATE, which it replaces.
  // The registered copy keeps the descriptor ports off the start decision.
  assign o_cand_valid = loaded_r && !fresh_r && (cand_r.is_reg || !reg_seen_r);
  assign o_cand_reg = cand_r.is_reg;
  assign o_cand_cancel = !cand_r.is_reg && (late_r || inactive_r);
  assign o_cand_llid = cand_r.is_reg || cand_r.gate.disc ? LLID_BCAST : {8'h00, cand_r.gate.llid};
  assign o_reg_ready = i_take && cand_r.is_reg;
  assign o_gate_ready = i_take && !cand_r.is_reg;

  // GATE OUTCOME
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_done_valid_r <= 1'b0;
      evt_r <= '0;
    end else begin
      gate_done_valid_r <= o_gate_ready;
      evt_r <= '0;
      evt_r[EV_DS_GATE_CANCEL] <= o_gate_ready && o_cand_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_gate_ready) begin
      gate_done_r.win_idx <= cand_r.gate.win_idx;
      gate_done_r.count <= cand_r.gate.count;
      gate_done_r.cancelled <= o_cand_cancel;
    end
  end

  assign o_gate_done_valid = gate_done_valid_r;
  assign o_gate_done = gate_done_r;
  assign o_frame = frame_bytes(cand_r);
  assign o_fcs = fcs_out_r;
  assign o_ts = ts_out_r;
  assign o_reg_taken = reg_taken_r;
  assign o_evt = evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_cand_valid)
  else $error("bat_ds_mac_mpcp: take without a candidate");

  a_loaded_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loaded_r |-> (cand_r.is_reg ? i_reg_valid : i_gate_valid))
  else $error("bat_ds_mac_mpcp: descriptor withdrawn before it was taken");

  a_reg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_reg_valid && !o_reg_ready |=> i_reg_valid && $stable(
      i_reg
  ))
  else $error("bat_ds_mac_mpcp: REGISTER descriptor changed before it was taken");

  a_gate_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_gate_valid && !o_gate_ready |=> i_gate_valid && $stable(
      i_gate
  ))
  else $error("bat_ds_mac_mpcp: GATE descriptor changed before it was taken");

  a_no_load_while_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_sent |=> !load [* 2])
  else $error("bat_ds_mac_mpcp: frame reloaded while its beats were read");
`endif

endmodule
