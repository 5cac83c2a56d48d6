// Downstream MAC and MAC Control: client ingress, MPCP frames, FEC-exact transmit.
module bat_ds_mac
  import bat_pkg::*;
  import bat_ds_mac_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input cfg_t  i_cfg,
    input time_t i_now,
    input logic  i_sweep_busy,

    // AXI4-Stream from the client
    input  logic [     AXIS_W-1:0] i_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_tkeep,
    input  logic                   i_tlast,
    input  logic [AXIS_USER_W-1:0] i_tuser,
    input  logic                   i_tvalid,
    output logic                   o_tready,

    input logic [LLID_N-1:0] i_llid_registered,
    input logic [LLID_N-1:0] i_llid_active,

    // REGISTER and GATE descriptors
    input  logic       i_reg_valid,
    input  reg_desc_t  i_reg,
    output logic       o_reg_ready,
    output logic       o_reg_sent_valid,
    output reg_desc_t  o_reg_sent,
    input  logic       i_gate_valid,
    input  gate_desc_t i_gate,
    output logic       o_gate_ready,
    output logic       o_gate_done_valid,
    output gate_done_t o_gate_done,

    // To the PCS
    output xgmii_blk_t [SLOTS-1:0] o_xgmii,
    output ds_side_t   [SLOTS-1:0] o_side,

    output evt_vec_t                 o_evt,
    output link_evt_t [DS_LANES-1:0] o_link_evt
);

  localparam int FIFO_DEPTH = 8;
  localparam int LEVEL_W = $clog2(FIFO_DEPTH + 1);

  // INGRESS
  logic push_valid;
  beat_t push;
  logic push_ready;
  logic [LEVEL_W-1:0] level;
  logic head_valid;
  beat_t head;
  logic pop;
  evt_vec_t evt_ingress;
  link_evt_t link_evt_ingress;

  bat_ds_mac_ingress #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_ingress (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sweep_busy     (i_sweep_busy),
      .i_tdata          (i_tdata),
      .i_tkeep          (i_tkeep),
      .i_tlast          (i_tlast),
      .i_tuser          (i_tuser),
      .i_tvalid         (i_tvalid),
      .o_tready         (o_tready),
      .i_llid_registered(i_llid_registered),
      .o_push_valid     (push_valid),
      .o_push           (push),
      .i_level          (level),
      .o_evt            (evt_ingress),
      .o_link_evt       (link_evt_ingress)
  );

  bat_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push_valid),
      .i_data (push),
      .o_ready(push_ready),
      .o_valid(head_valid),
      .o_data (head),
      .i_ready(pop),
      .o_level(level)
  );

  // MPCP FRAMES
  logic cand_valid;
  logic cand_reg;
  logic cand_cancel;
  logic [15:0] cand_llid;
  logic take;
  logic [8*MPCP_BYTES-1:0] mpcp_frame;
  logic [31:0] mpcp_fcs;
  tq_t mpcp_ts;
  evt_vec_t evt_mpcp;

  bat_ds_mac_mpcp u_mpcp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_now            (i_now),
      .i_llid_active    (i_llid_active),
      .i_reg_valid      (i_reg_valid),
      .i_reg            (i_reg),
      .o_reg_ready      (o_reg_ready),
      .i_gate_valid     (i_gate_valid),
      .i_gate           (i_gate),
      .o_gate_ready     (o_gate_ready),
      .o_gate_done_valid(o_gate_done_valid),
      .o_gate_done      (o_gate_done),
      .o_cand_valid     (cand_valid),
      .o_cand_reg       (cand_reg),
      .o_cand_cancel    (cand_cancel),
      .o_cand_llid      (cand_llid),
      .i_take           (take),
      .o_frame          (mpcp_frame),
      .o_fcs            (mpcp_fcs),
      .o_ts             (mpcp_ts),
      .o_reg_taken      (o_reg_sent),
      .o_evt            (evt_mpcp)
  );

  // TRANSMIT
  cyc_t cyc;
  logic sent_client;
  logic sent_gate;
  logic sent_reg;
  logic client_end;

  bat_ds_mac_sched u_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_busy (i_sweep_busy),
      .i_head_valid (head_valid),
      .i_head       (head),
      .o_pop        (pop),
      .i_cand_valid (cand_valid),
      .i_cand_reg   (cand_reg),
      .i_cand_cancel(cand_cancel),
      .i_cand_llid  (cand_llid),
      .o_take       (take),
      .o_cyc        (cyc)
  );

  bat_ds_mac_tx u_tx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cyc        (cyc),
      .i_pop        (pop),
      .i_head_data  (head.data),
      .i_mpcp_frame (mpcp_frame),
      .i_mpcp_fcs   (mpcp_fcs),
      .i_mpcp_ts    (mpcp_ts),
      .o_xgmii      (o_xgmii),
      .o_side       (o_side),
      .o_sent_client(sent_client),
      .o_sent_gate  (sent_gate),
      .o_sent_reg   (sent_reg),
      .o_client_end (client_end)
  );

  // EVENTS
  always_comb begin
    o_evt = evt_ingress | evt_mpcp;
    o_evt[EV_DS_FRAME] = sent_client;
    o_evt[EV_DS_GATE_SENT] = sent_gate;
    o_evt[EV_DS_REG_SENT] = sent_reg;
  end

  assign o_reg_sent_valid = sent_reg;

  // FRAMES SENT PER LINK
  // A client frame is counted in the cycle its /T/ or error block is on
  // o_xgmii, with its bytes from DA to FCS. An errored frame counts the
  // beats placed before its error block and no FCS.
  localparam logic [FRAME_BYTES_W-1:0] FCS_BYTES = FRAME_BYTES_W'(4);

  logic client_beat;
  llid_t sent_link;
  logic sent_bcast;
  logic [FRAME_BYTES_W-1:0] sent_bytes;
  llid_t sent_link_r;
  logic sent_bcast_r;
  logic [FRAME_BYTES_W-1:0] sent_bytes_r;
  link_evt_t ended2_r;  // frame ends, aligned with the transmit stages
  link_evt_t ended3_r;
  logic ended2_bcast_r;
  logic ended3_bcast_r;
  link_evt_t held_r;  // waits for the terminating block
  logic held_bcast_r;
  logic held_valid_r;
  link_evt_t link_evt_sent;

  assign client_beat = cyc.beat && !cyc.mpcp;
  assign sent_link   = cyc.first ? cyc.llid[LLID_W-1:0] : sent_link_r;
  assign sent_bcast  = cyc.first ? cyc.llid == LLID_BCAST : sent_bcast_r;

  always_comb begin
    sent_bytes = cyc.first ? '0 : sent_bytes_r;
    if (cyc.last) sent_bytes = sent_bytes + FRAME_BYTES_W'(cyc.bytes) + FCS_BYTES;
    else if (!cyc.err) sent_bytes = sent_bytes + FRAME_BYTES_W'(BEAT_BYTES);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_link_r    <= '0;
      sent_bcast_r   <= 1'b0;
      sent_bytes_r   <= '0;
      ended2_r       <= '0;
      ended3_r       <= '0;
      ended2_bcast_r <= 1'b0;
      ended3_bcast_r <= 1'b0;
    end else begin
      if (client_beat) begin
        sent_link_r  <= sent_link;
        sent_bcast_r <= sent_bcast;
        sent_bytes_r <= sent_bytes;
      end
      ended2_r.valid  <= client_beat && (cyc.last || cyc.err);
      ended2_r.link   <= sent_link;
      ended2_r.cnt    <= MIB_DS_FRAMES;
      ended2_r.inc    <= 3'd1;
      ended2_r.bytes  <= sent_bytes;
      ended2_r.marked <= 1'b0;
      ended2_bcast_r  <= sent_bcast;
      ended3_r        <= ended2_r;
      ended3_bcast_r  <= ended2_bcast_r;
    end
  end

  // The terminating block leaves one to three cycles after the frame end
  // reaches the last transmit stage, and the next frame end comes later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= '0;
      held_bcast_r <= 1'b0;
      held_valid_r <= 1'b0;
    end else begin
      if (ended3_r.valid) begin
        held_r       <= ended3_r;
        held_bcast_r <= ended3_bcast_r;
      end
      held_valid_r <= ended3_r.valid || held_valid_r && !client_end;
    end
  end

  always_comb begin
    link_evt_sent       = held_r;
    link_evt_sent.valid = client_end && held_valid_r && !held_bcast_r;
  end

  always_comb begin
    o_link_evt                  = '0;
    o_link_evt[DS_LANE_INGRESS] = link_evt_ingress;
    o_link_evt[DS_LANE_SENT]    = link_evt_sent;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fifo_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_valid |-> push_ready)
  else $error("bat_ds_mac: ingress FIFO overflow");

  a_reg_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_ready |-> i_reg_valid)
  else $error("bat_ds_mac: REGISTER ready without valid");

  a_gate_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_ready |-> i_gate_valid)
  else $error("bat_ds_mac: GATE ready without valid");

  a_one_mpcp_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_reg_ready && o_gate_ready))
  else $error("bat_ds_mac: REGISTER and GATE taken together");

  a_gate_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_ready |=> o_gate_done_valid)
  else $error("bat_ds_mac: GATE taken without an outcome");

  a_timestamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sent_gate || sent_reg |-> mpcp_ts == time_round(
      i_now
  ))
  else $error("bat_ds_mac: MPCP timestamp is not localTime of its /S/ block");

  a_end_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) client_end |-> held_valid_r)
  else $error("bat_ds_mac: client /T/ or /E/ block without a frame end");

  a_end_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ended3_r.valid && held_valid_r |-> client_end)
  else $error("bat_ds_mac: frame end overwrites one still waiting for its block");

  // Frame event rate, by blocks. A frame event's terminating block comes at
  // least 2 blocks after the one of the event before, and at least 3 after an
  // error block, because its gap then starts in the next block. The sent lane
  // of bat_stats is sized on this.
  logic [1:0] sent_space_r;  // blocks since the last event's block, up to 3
  logic sent_error_r;

  always_ff @(posedge i_clk) begin
    logic [1:0] space;
    logic error;
    logic found;
    logic term;
    logic err_block;
    if (!i_rst_n) begin
      sent_space_r <= 2'd3;
      sent_error_r <= 1'b0;
    end else begin
      space = sent_space_r;
      error = sent_error_r;
      found = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        err_block = o_xgmii[s].ctrl == '1 && o_xgmii[s].data == {8{XC_ERROR}};
        term = err_block;
        for (int k = 0; k < 8; k++) begin
          if (o_xgmii[s].ctrl[k] && o_xgmii[s].data[8*k+:8] == XC_TERM) term = 1'b1;
        end
        if (o_link_evt[DS_LANE_SENT].valid && term && !found) begin
          a_sent_space :
          assert (space >= (error ? 2'd2 : 2'd1))
          else
            $error(
                "bat_ds_mac: frame event %0d blocks after the last one, error block before %0d",
                space + 2'd1,
                error
            );
          found = 1'b1;
          space = '0;
          error = err_block;
        end else if (space != 2'd3) space = space + 1'b1;
      end
      a_sent_block :
      assert (!o_link_evt[DS_LANE_SENT].valid || found)
      else $error("bat_ds_mac: frame event without a terminating block");
      sent_space_r <= space;
      sent_error_r <= error;
    end
  end

  a_mpcp_slot0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sent_gate || sent_reg |-> o_side[0].sop && o_xgmii[0].ctrl[0] && o_xgmii[0].data[7:0] == XC_START)
  else $error("bat_ds_mac: MPCP /S/ not at byte 0 of slot 0");

  // The PCS contract checked on the output: mirror the phase and deficit of
  // the blocks as they leave and compare with the sideband at every /S/.
  logic [4:0] line_phase_r;
  logic [DEFICIT_W-1:0] line_deficit_r;

  always_ff @(posedge i_clk) begin
    logic [4:0] phase;
    logic [DEFICIT_W-1:0] deficit;
    logic idle;
    if (!i_rst_n || i_sweep_busy) begin
      line_phase_r   <= '0;
      line_deficit_r <= '0;
    end else begin
      phase   = line_phase_r;
      deficit = line_deficit_r;
      for (int s = 0; s < SLOTS; s++) begin
        idle = o_xgmii[s].ctrl == '1 && o_xgmii[s].data == {8{XC_IDLE}};
        if (o_side[s].sop) begin
          a_side_phase :
          assert (deficit == '0 && phase == o_side[s].phase)
          else
            $error(
                "bat_ds_mac: /S/ leaves at phase %0d deficit %0d, sideband says %0d",
                phase,
                deficit,
                o_side[s].phase
            );
          a_side_start :
          assert (o_xgmii[s].ctrl[0] && o_xgmii[s].data[7:0] == XC_START
                  || o_xgmii[s].ctrl[4] && o_xgmii[s].data[39:32] == XC_START)
          else $error("bat_ds_mac: sideband /S/ without a start character");
        end
        if (idle && deficit != '0) deficit = deficit - 1'b1;
        else if (phase == 5'(CW_DATA - 1)) begin
          phase   = '0;
          deficit = deficit + DEFICIT_W'(CW_PAR);
        end else phase = phase + 1'b1;
      end
      line_phase_r   <= phase;
      line_deficit_r <= deficit;
    end
  end
`endif

endmodule
