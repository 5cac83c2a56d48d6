// Transmit pipeline: beat data, FCS, lane alignment, preamble and control characters.
module bat_ds_mac_tx
  import bat_pkg::*;
  import bat_ds_mac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cyc_t              i_cyc,
    input logic              i_pop,
    input logic [AXIS_W-1:0] i_head_data,

    // MPCP frame taken by the scheduler
    input logic [8*MPCP_BYTES-1:0] i_mpcp_frame,
    input logic [            31:0] i_mpcp_fcs,
    input tq_t                     i_mpcp_ts,

    output xgmii_blk_t [SLOTS-1:0] o_xgmii,
    output ds_side_t   [SLOTS-1:0] o_side,
    output logic                   o_sent_client,
    output logic                   o_sent_gate,
    output logic                   o_sent_reg,
    output logic                   o_client_end
);

  localparam int LANES = BEAT_BYTES;
  localparam logic [8:0] CH_IDLE = {1'b1, XC_IDLE};
  localparam logic [8:0] CH_START = {1'b1, XC_START};
  localparam logic [8:0] CH_TERM = {1'b1, XC_TERM};
  localparam logic [8:0] CH_ERROR = {1'b1, XC_ERROR};
  localparam logic [7:0] PRE_DATA = 8'h55;
  localparam logic [7:0] PRE_SLD = 8'hD5;

  typedef logic [8:0] char_t;  // control flag and byte
  typedef char_t [LANES-1:0] line_t;

  // STAGE 1: BEAT DATA AND FCS FIRST HALF
  logic [AXIS_W-1:0] head_r;
  logic [AXIS_W-1:0] beat;
  logic [AXIS_W-1:0] mpcp_beat;
  logic [8*MPCP_BYTES+31:0] mpcp_padded;
  logic [31:0] crc_run_r;
  logic [31:0] crc_in;
  logic [31:0] crc_full;
  logic [31:0] crc_8;
  logic [31:0] crc_4;
  logic [31:0] step_8;
  logic [31:0] step_4;
  logic [55:0] rest_8;  // at most 7 bytes are left after a step
  logic [23:0] rest_4;

  always_ff @(posedge i_clk) begin
    if (i_pop) head_r <= i_head_data;
  end

  assign mpcp_padded = {32'h0, i_mpcp_frame};

  always_comb begin
    mpcp_beat = mpcp_padded[AXIS_W*i_cyc.index+:AXIS_W];
    if (i_cyc.index == 2'd1) begin
      mpcp_beat[31:0] = {i_mpcp_ts[7:0], i_mpcp_ts[15:8], i_mpcp_ts[23:16], i_mpcp_ts[31:24]};
    end
  end

  always_comb begin
    beat = '0;
    if (i_cyc.mpcp) beat = mpcp_beat;
    else if (i_cyc.fifo) begin
      for (int b = 0; b < LANES; b++) begin
        if (BYTES_W'(b) < i_cyc.keep) beat[8*b+:8] = head_r[8*b+:8];
      end
    end
  end

  assign crc_in = i_cyc.first ? 32'hFFFF_FFFF : crc_run_r;

  bat_ds_mac_crc #(
      .BYTES(16)
  ) u_crc_16 (
      .i_crc (crc_in),
      .i_data(beat),
      .o_crc (crc_full)
  );

  // A last beat of fewer than 16 bytes runs through 8, 4, 2 and 1 byte steps
  // picked by its length, split over two stages.
  bat_ds_mac_crc #(
      .BYTES(8)
  ) u_crc_8 (
      .i_crc (crc_in),
      .i_data(beat[63:0]),
      .o_crc (crc_8)
  );

  assign step_8 = i_cyc.bytes[3] ? crc_8 : crc_in;
  assign rest_8 = i_cyc.bytes[3] ? beat[119:64] : beat[55:0];

  bat_ds_mac_crc #(
      .BYTES(4)
  ) u_crc_4 (
      .i_crc (step_8),
      .i_data(rest_8[31:0]),
      .o_crc (crc_4)
  );

  assign step_4 = i_cyc.bytes[2] ? crc_4 : step_8;
  assign rest_4 = i_cyc.bytes[2] ? rest_8[55:32] : rest_8[23:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) crc_run_r <= '0;
    else if (i_cyc.beat && !i_cyc.mpcp) crc_run_r <= crc_full;
  end

  cyc_t cyc2_r;
  logic [AXIS_W-1:0] beat2_r;
  logic [31:0] crc2_r;
  logic [23:0] rest2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cyc2_r <= '0;
    else cyc2_r <= i_cyc;
  end

  always_ff @(posedge i_clk) begin
    beat2_r <= beat;
    crc2_r  <= i_cyc.bytes[4] ? crc_full : step_4;
    rest2_r <= rest_4;
  end

  // STAGE 2: FCS SECOND HALF
  logic [31:0] crc_2;
  logic [31:0] crc_1;
  logic [31:0] step_2;
  logic [ 7:0] rest_2;
  logic [31:0] crc_last;
  logic [31:0] fcs;

  bat_ds_mac_crc #(
      .BYTES(2)
  ) u_crc_2 (
      .i_crc (crc2_r),
      .i_data(rest2_r[15:0]),
      .o_crc (crc_2)
  );

  assign step_2 = cyc2_r.bytes[1] ? crc_2 : crc2_r;
  assign rest_2 = cyc2_r.bytes[1] ? rest2_r[23:16] : rest2_r[7:0];

  bat_ds_mac_crc #(
      .BYTES(1)
  ) u_crc_1 (
      .i_crc (step_2),
      .i_data(rest_2),
      .o_crc (crc_1)
  );

  assign crc_last = cyc2_r.bytes[0] ? crc_1 : step_2;
  assign fcs = cyc2_r.mpcp ? i_mpcp_fcs : ~crc_last;

  // The beat source fields were used in the first stage.
  /* verilator lint_off UNUSEDSIGNAL */
  cyc_t cyc3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AXIS_W-1:0] beat3_r;
  logic [31:0] fcs3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cyc3_r <= '0;
    else cyc3_r <= cyc2_r;
  end

  always_ff @(posedge i_clk) begin
    beat3_r <= beat2_r;
    if (cyc2_r.last) fcs3_r <= fcs;
  end

  // STAGE 3: CHARACTERS
  line_t ext;
  line_t prev_r;
  line_t lane;
  logic [LANES-1:0] ext_end;  // client /T/ lanes, rotated with the characters
  logic [LANES-1:0] prev_end_r;
  logic [LANES-1:0] lane_end;
  logic last_mpcp_r;
  logic client_end;
  logic [7:0] crc8;
  logic [7:0][7:0] preamble;

  always_comb begin
    logic [BYTES_W:0] offset;
    for (int i = 0; i < LANES; i++) begin
      ext[i] = CH_IDLE;
      offset = '0;
      if (cyc3_r.beat && !cyc3_r.err && (!cyc3_r.last || BYTES_W'(i) < cyc3_r.bytes)) begin
        ext[i] = {1'b0, beat3_r[8*i+:8]};
      end else if (cyc3_r.last || cyc3_r.tail) begin
        offset = (BYTES_W + 1)'(i) - (BYTES_W + 1)'(cyc3_r.bytes);
        if (cyc3_r.tail) offset = offset + (BYTES_W + 1)'(LANES);
        if (offset < (BYTES_W + 1)'(4)) ext[i] = {1'b0, fcs3_r[8*offset[1:0]+:8]};
        else if (offset == (BYTES_W + 1)'(4)) ext[i] = CH_TERM;
      end
    end
  end

  // A tail cycle belongs to the frame of the last beat before it.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      ext_end[i] = ext[i] == CH_TERM && (cyc3_r.tail ? !last_mpcp_r : !cyc3_r.mpcp);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_r      <= {LANES{CH_IDLE}};
      prev_end_r  <= '0;
      last_mpcp_r <= 1'b0;
    end else begin
      prev_r     <= ext;
      prev_end_r <= ext_end;
      if (cyc3_r.last) last_mpcp_r <= cyc3_r.mpcp;
    end
  end

  always_comb begin
    crc8 = '0;
    crc8 = crc8_byte(crc8, PRE_SLD);
    crc8 = crc8_byte(crc8, PRE_DATA);
    crc8 = crc8_byte(crc8, PRE_DATA);
    crc8 = crc8_byte(crc8, cyc3_r.llid[15:8]);
    crc8 = crc8_byte(crc8, cyc3_r.llid[7:0]);
    preamble = {
      crc8, cyc3_r.llid[7:0], cyc3_r.llid[15:8], PRE_DATA, PRE_DATA, PRE_SLD, PRE_DATA, 8'h00
    };
  end

  line_t low;
  logic [2*LANES-1:0][8:0] joined;
  logic [LANES-1:0] low_end;
  logic [2*LANES-1:0] joined_end;

  always_comb begin
    logic [4:0] offset;
    low = cyc3_r.first ? {LANES{CH_IDLE}} : prev_r;
    joined = {ext, low};
    low_end = cyc3_r.first ? '0 : prev_end_r;
    joined_end = {ext_end, low_end};
    for (int i = 0; i < LANES; i++) begin
      lane[i]     = joined[5'(LANES+i)-{1'b0, cyc3_r.rot, 2'b00}];
      lane_end[i] = joined_end[5'(LANES+i)-{1'b0, cyc3_r.rot, 2'b00}];
    end

    if (cyc3_r.pre_hi) begin
      for (int j = 0; j < 4; j++) lane[j] = {1'b0, preamble[4+j]};
    end
    for (int i = 0; i < LANES; i++) begin
      offset = 5'(i) - {1'b0, cyc3_r.sop_quad, 2'b00};
      if (cyc3_r.sop && offset < 5'd8) begin
        lane[i] = offset == '0 ? CH_START : {1'b0, preamble[offset[2:0]]};
      end
    end

    // The error block takes the whole block where the missing beat would start.
    if (cyc3_r.err) begin
      for (int j = 0; j < 8; j++) lane[8*int'(cyc3_r.rot[1])+j] = CH_ERROR;
    end
  end

  assign client_end = |lane_end || cyc3_r.err && !cyc3_r.mpcp;

  // OUTPUT
  xgmii_blk_t [SLOTS-1:0] xgmii_r;
  ds_side_t [SLOTS-1:0] side_r;
  logic sent_client_r;
  logic sent_gate_r;
  logic sent_reg_r;
  logic client_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        xgmii_r[s].data <= {8{XC_IDLE}};
        xgmii_r[s].ctrl <= '1;
      end
      side_r <= '0;
      sent_client_r <= 1'b0;
      sent_gate_r <= 1'b0;
      sent_reg_r <= 1'b0;
      client_end_r <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int j = 0; j < 8; j++) begin
          xgmii_r[s].data[8*j+:8] <= lane[8*s+j][7:0];
          xgmii_r[s].ctrl[j] <= lane[8*s+j][8];
        end
        side_r[s] <= cyc3_r.sop && int'(cyc3_r.sop_quad[1]) == s ? cyc3_r.side : '0;
      end
      sent_client_r <= cyc3_r.sop && !cyc3_r.sop_mpcp;
      sent_gate_r <= cyc3_r.sop && cyc3_r.sop_mpcp && !cyc3_r.sop_reg;
      sent_reg_r <= cyc3_r.sop && cyc3_r.sop_reg;
      client_end_r <= client_end;
    end
  end

  assign o_xgmii = xgmii_r;
  assign o_side = side_r;
  assign o_sent_client = sent_client_r;
  assign o_sent_gate = sent_gate_r;
  assign o_sent_reg = sent_reg_r;
  assign o_client_end = client_end_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tail_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cyc3_r.tail |-> $past(cyc3_r.last))
  else $error("bat_ds_mac_tx: tail without a last beat");

  logic [LANES-1:0] term_lanes;

  always_comb begin
    for (int i = 0; i < LANES; i++) term_lanes[i] = lane[i] == CH_TERM;
  end

  a_end_is_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_end & ~term_lanes) == '0)
  else $error("bat_ds_mac_tx: a client /T/ lane overwritten");

  a_start_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cyc3_r.sop |-> cyc3_r.sop_quad[0] == 1'b0 || !cyc3_r.sop_mpcp)
  else $error("bat_ds_mac_tx: MPCP /S/ off lane 0");
`endif

endmodule
