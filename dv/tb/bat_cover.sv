// Cover points of the test plan, bound to the ports of bat_olt and its units.

// TOP LEVEL
module bat_cover
  import bat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_presetn,
    input logic o_pma_tx_laser_en,
    input logic o_us_tvalid
);

  logic rst_n_q;
  logic presetn_q;

  always @(posedge i_clk) begin
    rst_n_q   <= i_rst_n;
    presetn_q <= i_presetn;
  end

  // Each reset alone, with the downstream line running
  c_rst_mid_traffic :
  cover property (@(posedge i_clk) !i_rst_n && rst_n_q && i_presetn && o_pma_tx_laser_en);

  c_presetn_mid_traffic :
  cover property (@(posedge i_clk) !i_presetn && presetn_q && i_rst_n && o_pma_tx_laser_en);

  c_presetn_mid_upstream :
  cover property (@(posedge i_clk) !i_presetn && i_rst_n && o_us_tvalid);

endmodule

// DOWNSTREAM MAC
module bat_cover_ds_mac
  import bat_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_tlast,
    input logic                    i_tvalid,
    input logic                    o_tready,
    input logic       [LLID_N-1:0] i_llid_active,
    input logic                    i_reg_valid,
    input reg_desc_t               i_reg,
    input logic                    o_reg_ready,
    input logic                    i_gate_valid,
    input gate_desc_t              i_gate,
    input logic                    o_gate_ready,
    input logic                    o_gate_done_valid,
    input gate_done_t              o_gate_done,
    input xgmii_blk_t [ SLOTS-1:0] o_xgmii,
    input evt_vec_t                o_evt
);

  logic gate_inactive_q;
  logic rst_n_q;
  logic in_frame;
  logic last_taken_q;

  always @(posedge i_clk) begin
    if (o_gate_ready) gate_inactive_q <= !i_gate.disc && !i_llid_active[i_gate.llid];
    rst_n_q <= i_rst_n;
    last_taken_q <= i_rst_n && i_tvalid && o_tready && i_tlast;
  end

  // The client is not reset with the MAC, so the frame state follows the handshake only
  always @(posedge i_clk) begin
    if (i_tvalid && o_tready) in_frame <= !i_tlast;
  end

  logic start_lane4;
  logic start_slot1;
  logic error_block;

  always_comb begin
    start_lane4 = 1'b0;
    error_block = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (o_xgmii[s].ctrl == 8'h1F && o_xgmii[s].data[39:32] == XC_START) start_lane4 = 1'b1;
      if (o_xgmii[s].ctrl == 8'hFF && o_xgmii[s].data == {8{XC_ERROR}}) error_block = 1'b1;
    end
    start_slot1 = o_xgmii[1].ctrl[0] && o_xgmii[1].data[7:0] == XC_START;
  end

  // GATES AND REGISTERS
  c_gate_cancel_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gate_done_valid && o_gate_done.cancelled && !gate_inactive_q);

  c_gate_cancel_dereg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gate_done_valid && o_gate_done.cancelled && gate_inactive_q);

  c_gate_four_grants :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gate_done_valid && !o_gate_done.cancelled && o_gate_done.count == 3'd4);

  c_gate_discovery :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_ready && i_gate.disc);

  c_reg_deny_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reg_ready && i_reg.flags == REG_FLAG_DENY);

  c_reg_dereg_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reg_ready && i_reg.flags == REG_FLAG_DEREGISTER);

  c_reg_meets_gate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reg_valid && i_gate_valid && o_reg_ready);

  // CLIENT
  c_rst_mid_ds_frame :
  cover property (@(posedge i_clk) !i_rst_n && rst_n_q && in_frame);

  c_ds_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) last_taken_q && i_tvalid && o_tready);

  // LINE
  c_start_lane4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start_lane4);

  c_start_slot1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start_slot1);

  c_error_block :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_block);

  // EVENTS
  c_ev_ds_unreg_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_DS_UNREG_DROP]);

  c_ev_ds_oversize :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_DS_OVERSIZE]);

  c_ev_ds_client_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_DS_CLIENT_ERR]);

  c_ev_ds_underrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_DS_UNDERRUN]);

  c_ev_ds_reset_discard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_DS_RESET_DISCARD]);

  c_ev_ds_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_DS_FRAME]);

  c_ev_ds_gate_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_DS_GATE_SENT]);

  c_ev_ds_gate_cancel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_DS_GATE_CANCEL]);

  c_ev_ds_reg_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_DS_REG_SENT]);

endmodule

// DOWNSTREAM PCS
module bat_cover_ds_pcs
  import bat_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_sweep_busy,
    input xgmii_blk_t [SLOTS-1:0] i_xgmii,
    input ds_side_t   [SLOTS-1:0] i_side,
    input logic       [PMA_W-1:0] o_pma_data,
    input logic                   o_pma_laser_en,
    input logic                   o_fatal,
    input evt_vec_t               o_evt
);

  localparam int DEEP = 32;  // occupancy that long frames reach
  localparam int HIGH_WATER = 40;
  // A block offered at the input enters the buffer 4 cycles later, and a data
  // block on the line left it 5 cycles earlier. The mirror is registered, so
  // it trails the buffer's own count by 6 cycles.
  localparam int IN_TO_LINE = 9;

  // Mirror of the idle deletion, from the first cycle after the sweep
  logic started;
  int position;  // codeword data position of the next kept block
  int deficit;
  logic in_frame;
  logic idle_crossed;
  int occupancy;
  int kept_delay[IN_TO_LINE];
  logic end_exact;
  logic end_past;
  logic sop_after_cross;
  logic sop_phase_last;

  function automatic logic is_idle(input xgmii_blk_t block);
    return block.ctrl == 8'hFF && block.data == {8{XC_IDLE}};
  endfunction

  // Lane of /T/ in a block, or 8 when there is none
  function automatic int term_lane(input xgmii_blk_t block);
    int found;
    found = 8;
    for (int lane = 7; lane >= 0; lane--) begin
      if (block.ctrl[lane] && block.data[8*lane+:8] == XC_TERM) found = lane;
    end
    return found;
  endfunction

  always @(posedge i_clk) begin
    int   position_now;
    int   deficit_now;
    logic in_frame_now;
    logic crossed_now;
    int   kept;
    int   line_data;
    int   lane;
    end_exact <= 1'b0;
    end_past <= 1'b0;
    sop_after_cross <= 1'b0;
    sop_phase_last <= 1'b0;
    if (!i_rst_n) begin
      started <= 1'b0;
      position <= 0;
      deficit <= 0;
      in_frame <= 1'b0;
      idle_crossed <= 1'b0;
      occupancy <= 0;
      for (int stage = 0; stage < IN_TO_LINE; stage++) kept_delay[stage] <= 0;
    end else begin
      position_now = position;
      deficit_now = deficit;
      in_frame_now = in_frame;
      crossed_now = idle_crossed;
      kept = 0;
      if (started || !i_sweep_busy) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (is_idle(i_xgmii[s]) && deficit_now != 0) begin
            deficit_now--;
            continue;
          end
          kept++;
          if (i_side[s].sop) begin
            in_frame_now = 1'b1;
            sop_after_cross <= crossed_now;
            sop_phase_last  <= i_side[s].phase == 5'(CW_DATA - 1);
            crossed_now = 1'b0;
          end

          // The last byte of the frame is the one before /T/
          lane = term_lane(i_xgmii[s]);
          if (in_frame_now && lane < 8) begin
            if (lane == 0 && position_now == 0) end_exact <= 1'b1;
            if (lane == 1 && position_now == 0) end_past <= 1'b1;
            in_frame_now = 1'b0;
          end else if (in_frame_now && i_xgmii[s].ctrl == 8'hFF) begin
            in_frame_now = 1'b0;
          end

          if (!in_frame_now && is_idle(i_xgmii[s]) && position_now == CW_DATA - 1)
            crossed_now = 1'b1;
          if (position_now == CW_DATA - 1) begin
            position_now = 0;
            deficit_now += CW_PAR;
          end else begin
            position_now++;
          end
        end
        started <= 1'b1;
      end
      position <= position_now;
      deficit <= deficit_now;
      in_frame <= in_frame_now;
      idle_crossed <= crossed_now;

      // Occupancy from the kept blocks and the data blocks on the line
      line_data = 0;
      if (o_pma_laser_en) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (o_pma_data[BLK_W*s+:2] == SH_DATA || o_pma_data[BLK_W*s+:2] == SH_CTRL) line_data++;
        end
      end
      kept_delay[0] <= kept;
      for (int stage = 1; stage < IN_TO_LINE; stage++) kept_delay[stage] <= kept_delay[stage-1];
      occupancy <= occupancy + kept_delay[IN_TO_LINE-1] - line_data;
    end
  end

  // The end positions are those of the block holding the frame's last byte
  c_cw_end_exact :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || o_fatal) end_exact);

  c_cw_end_past :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || o_fatal) end_past);

  c_sop_phase_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || o_fatal) sop_phase_last);

  c_sop_after_idle_cross :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || o_fatal) sop_after_cross);

  c_fec_buf_above_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || o_fatal) occupancy > DEEP);

  c_fec_buf_above_40 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || o_fatal) occupancy > HIGH_WATER);

  c_ev_fec_buf_fatal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_FEC_BUF_FATAL]);

endmodule

// BURST RECEIVER
module bat_cover_us_sync
  import bat_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input cfg_t                   i_cfg,
    input time_t                  i_now,
    input logic                   o_pma_rx_reset,
    input logic                   o_pma_rx_rate,
    input logic                   i_win_valid,
    input win_t                   i_win,
    input logic                   o_win_pop,
    input us_slot_t   [SLOTS-1:0] o_slot,
    input burst_tag_t             o_tag,
    input bat_us1g_pkg::us1g_pcs_evt_t i_evt1g,
    input evt_vec_t               o_evt
);

  localparam int RECENT = 4;  // windows kept for matching a burst to its window

  win_t recent[RECENT];
  logic [RECENT-1:0] recent_valid;
  logic in_burst;
  int blocks;
  int edge_sign;  // +1 or -1 at the tolerance, 0 elsewhere
  logic burst_done;
  int done_edge;
  int done_residue;
  logic [31:0] tq_q;

  function automatic logic signed [39:0] offset_bits(input burst_tag_t tag, input win_t win);
    ltime_t expected;
    expected.tq = win.bd;
    expected.fifth = '0;
    expected.lbit = '0;
    return ltime_diff_bits(tag.bd_time, expected);
  endfunction

  always @(posedge i_clk) begin
    logic active;
    int count;
    int sign;
    logic signed [39:0] span;
    logic signed [39:0] offset;
    burst_done <= 1'b0;
    tq_q <= i_now.tq;
    if (!i_rst_n) begin
      recent_valid <= '0;
      in_burst <= 1'b0;
      blocks <= 0;
      edge_sign <= 0;
    end else begin
      if (i_win_valid && o_win_pop) begin
        recent[0] <= i_win;
        for (int k = 1; k < RECENT; k++) recent[k] <= recent[k-1];
        recent_valid <= {recent_valid[RECENT-2:0], 1'b1};
      end
      active = in_burst;
      count  = blocks;
      sign   = edge_sign;
      span   = 40'sd165 * $signed({32'd0, i_cfg.win_tol});
      for (int s = 0; s < SLOTS; s++) begin
        if (!o_slot[s].valid) continue;
        if (o_slot[s].burst_start) begin
          active = 1'b1;
          count  = 0;
          sign   = 0;
          for (int k = 0; k < RECENT; k++) begin
            if (!recent_valid[k] || recent[k].disc || recent[k].llid != o_tag.llid || o_tag.disc)
              continue;
            offset = offset_bits(o_tag, recent[k]);
            if (offset == span) sign = 1;
            if (offset == -span) sign = -1;
          end
        end
        if (active) count++;
        if (active && o_slot[s].burst_end) begin
          active = 1'b0;
          burst_done <= o_slot[s].kind == BK_PARITY;
          done_edge <= sign;
          // line blocks of the burst: data, parity and both delimiters
          done_residue <= (count + 2) % 5;
        end
      end
      in_burst <= active;
      blocks <= count;
      edge_sign <= sign;
    end
  end

  logic wrapped;
  assign wrapped = i_now.tq == '0 && tq_q == '1;

  // ARRIVAL AT THE TOLERANCE, BY LINE BLOCKS MOD 5
  c_tol_plus_mod0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_done && done_edge == 1 && done_residue == 0);

  c_tol_plus_mod1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_done && done_edge == 1 && done_residue == 1);

  c_tol_plus_mod2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_done && done_edge == 1 && done_residue == 2);

  c_tol_plus_mod3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_done && done_edge == 1 && done_residue == 3);

  c_tol_plus_mod4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_done && done_edge == 1 && done_residue == 4);

  c_tol_minus_mod0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_done && done_edge == -1 && done_residue == 0);

  c_tol_minus_mod1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_done && done_edge == -1 && done_residue == 1);

  c_tol_minus_mod2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_done && done_edge == -1 && done_residue == 2);

  c_tol_minus_mod3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_done && done_edge == -1 && done_residue == 3);

  c_tol_minus_mod4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_done && done_edge == -1 && done_residue == 4);

  // WINDOWS AND WRAP
  c_wrap_in_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wrapped && in_burst);

  c_window_over_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_valid && o_win_pop && i_win.stop < i_win.start);

  c_window_cancelled_popped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_win_valid && o_win_pop && i_win.cancelled);

  c_discovery_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_slot[0].valid && o_slot[0].burst_start && o_tag.disc);

  c_rx_reset_pulse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_pma_rx_reset);

  // RATE SWITCHES
  logic rate_q;
  always @(posedge i_clk) rate_q <= o_pma_rx_rate;

  c_rate_switch_to_1g :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_pma_rx_reset && o_pma_rx_rate && !rate_q);

  c_rate_switch_to_10g :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_pma_rx_reset && !o_pma_rx_rate && rate_q);

  // 1G BURSTS
  c_burst_1g_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt1g.accept);

  c_collision_1g :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt1g.collision);

  // EVENTS
  c_ev_burst_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_BURST_OK]);

  c_ev_burst_missed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_BURST_MISSED]);

  c_ev_burst_unexpected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_BURST_UNEXPECTED]);

  c_ev_burst_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_BURST_CUT]);

  c_ev_burst_dereg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_BURST_DEREG]);

  c_ev_collision :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_COLLISION]);

endmodule

// UPSTREAM DECODER
module bat_cover_us_fec
  import bat_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input us_slot_t  [SLOTS-1:0] i_slot,
    input fec_slot_t [SLOTS-1:0] o_slot,
    input logic      [      4:0] o_sym_corr,
    input evt_vec_t              o_evt
);

  localparam int LANE_STAGE = 16;  // cycles of one lane stage
  localparam int LANE_REUSE = 17;  // least spacing of first pairs in one lane
  localparam int TAG_ENTRIES = 8;
  localparam int TAG_WINDOW = 54;  // cycles a tag entry is held before its burst leaves
  localparam int VERDICT_OK = 0;
  localparam int VERDICT_CORR = 1;
  localparam int VERDICT_FAIL = 2;

  typedef struct {
    int          blocks;          // data blocks
    logic        shortened_last;  // the burst's last codeword, k below 27, ended by its parity
    logic [64:0] check;           // XOR of the data blocks without bit 1
  } codeword_t;

  codeword_t arrived[$];
  int verdicts[$];
  int pending;
  int since_start;
  logic open_word;
  int in_blocks;
  logic [64:0] in_check;
  int out_blocks;
  logic [64:0] out_check;
  logic close_pair;
  logic short_parity_only;
  logic single_block;
  int now;
  int first_pair[2];  // first pairs of the two latest codewords, newest first
  int burst_starts[$];
  logic lane_taken;
  logic tags_full;

  // Bit 1 is rebuilt from bit 0 in a codeword that passes, so it is left out
  function automatic logic [64:0] reduced(input logic [BLK_W-1:0] block);
    return {block[BLK_W-1:2], block[0]};
  endfunction

  always @(posedge i_clk) begin
    int started;
    int decided;
    logic open;
    int blocks;
    logic [64:0] check;
    int done;
    logic [64:0] done_check;
    codeword_t word;
    codeword_t head;
    int verdict;
    int pairs[2];
    close_pair <= 1'b0;
    short_parity_only <= 1'b0;
    single_block <= 1'b0;
    lane_taken <= 1'b0;
    tags_full <= 1'b0;
    if (!i_rst_n) begin
      now <= 0;
      first_pair <= '{-LANE_STAGE * 2, -LANE_STAGE * 2};
      burst_starts.delete();
      arrived.delete();
      verdicts.delete();
      pending <= 0;
      since_start <= LANE_STAGE;
      open_word <= 1'b0;
      in_blocks <= 0;
      in_check <= '0;
      out_blocks <= 0;
      out_check <= '0;
    end else begin
      if (o_evt[EV_FEC_CW_OK]) verdicts.push_back(VERDICT_OK);
      if (o_evt[EV_FEC_CW_CORR]) verdicts.push_back(VERDICT_CORR);
      if (o_evt[EV_FEC_CW_FAIL]) verdicts.push_back(VERDICT_FAIL);
      decided = int'(o_evt[EV_FEC_CW_OK]) + int'(o_evt[EV_FEC_CW_CORR]) + int'(o_evt[EV_FEC_CW_FAIL]);

      // Codewords as they arrive: each ends where the next starts or at the burst end
      started = 0;
      open = open_word;
      blocks = in_blocks;
      check = in_check;
      for (int s = 0; s < SLOTS; s++) begin
        if (!i_slot[s].valid) continue;
        if (i_slot[s].cw_start) begin
          if (open) begin
            word.blocks = blocks;
            word.check = check;
            word.shortened_last = 1'b0;
            arrived.push_back(word);
          end
          if (since_start < LANE_STAGE) close_pair <= 1'b1;
          started++;
          open   = 1'b1;
          blocks = 0;
          check  = '0;
        end
        if (open && i_slot[s].kind != BK_PARITY) begin
          blocks++;
          check ^= reduced(i_slot[s].blk);
        end
        if (open && i_slot[s].burst_end) begin
          word.blocks = blocks;
          word.check = check;
          word.shortened_last = i_slot[s].kind == BK_PARITY && blocks < CW_DATA;
          arrived.push_back(word);
          if (blocks == 1) single_block <= 1'b1;
          open = 1'b0;
        end
      end
      open_word <= open;
      in_blocks <= blocks;
      in_check <= check;
      since_start <= started > 0 ? 1 : (since_start < LANE_STAGE ? since_start + 1 : LANE_STAGE);
      pending <= pending + started - decided;

      // A first pair is the first block's cycle, or the next one from slot 1
      now <= now + 1;
      pairs = first_pair;
      for (int s = 0; s < SLOTS; s++) begin
        if (!i_slot[s].valid) continue;
        if (i_slot[s].burst_start) begin
          while (burst_starts.size() > 0 && burst_starts[0] < now - TAG_WINDOW) void'(burst_starts.pop_front());
          if (burst_starts.size() >= TAG_ENTRIES) tags_full <= 1'b1;
          burst_starts.push_back(now);
        end
        if (i_slot[s].cw_start) begin
          if (now + s - pairs[1] < LANE_REUSE) lane_taken <= 1'b1;
          pairs[1] = pairs[0];
          pairs[0] = now + s;
        end
      end
      first_pair <= pairs;

      // The same codewords as they leave, parity removed
      done = out_blocks;
      done_check = out_check;
      for (int s = 0; s < SLOTS; s++) begin
        if (!o_slot[s].valid || arrived.size() == 0) continue;
        done++;
        done_check ^= reduced(o_slot[s].blk);
        head = arrived[0];
        if (done >= head.blocks) begin
          verdict = verdicts.size() > 0 ? verdicts.pop_front() : -1;
          if (head.shortened_last && verdict == VERDICT_CORR && done_check == head.check)
            short_parity_only <= 1'b1;
          void'(arrived.pop_front());
          done = 0;
          done_check = '0;
        end
      end
      out_blocks <= done;
      out_check  <= done_check;
    end
  end

  c_fec_both_lanes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_pair);

  c_fec_three_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pending >= 3);

  // Corrected, yet every data block left as it came: the errors were in parity
  c_fec_short_parity_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) short_parity_only);

  c_fec_single_block :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) single_block);

  // The third of three codewords closer than two lanes can take
  c_fec_lane_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lane_taken);

  c_fec_tags_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tags_full);

  c_fec_sixteen_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_FEC_CW_CORR] && o_sym_corr == 5'd16);

  c_ev_fec_cw_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_FEC_CW_OK]);

  c_ev_fec_cw_corr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_FEC_CW_CORR]);

  c_ev_fec_cw_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_FEC_CW_FAIL]);

endmodule

// UPSTREAM MAC
module bat_cover_us_mac
  import bat_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input fec_slot_t  [      SLOTS-1:0] i_slot,
    input burst_tag_t                   i_tag,
    input logic       [AXIS_KEEP_W-1:0] o_tkeep,
    input logic                         o_tlast,
    input logic                         o_tvalid,
    input logic                         i_tready,
    input logic                         o_msg_valid,
    input mpcp_msg_t                    o_msg,
    input logic                         i_msg_ready,
    input logic                         o_rpt_valid,
    input logic                         i_rpt_ready,
    input logic                         o_us1g_beat_ready,
    input logic                         i_msg1g_valid,
    input evt_vec_t                     o_evt,
    input logic       [            1:0] o_code_count,
    // The 10G message before the merge is not visible at the ports
    input logic                         msg10_valid
);

  localparam int LONGEST_BEATS = 125;  // 1,996 bytes without FCS
  localparam int SHORTEST_BEATS = 4;  // 60 bytes without FCS
  localparam int HOLD_LONG = 1000;  // cycles of client backpressure

  tq_t  arrival_tq;
  int   beats;
  int   hold;
  logic rst_n_q;
  logic last_taken_q;  // the previous cycle took a frame's last beat
  logic last_1g_q;  // that frame came from the 1G path
  logic first_beat;

  assign first_beat = o_tvalid && i_tready && beats == 0;

  always @(posedge i_clk) begin
    rst_n_q <= i_rst_n;
    last_taken_q <= i_rst_n && o_tvalid && i_tready && o_tlast;
    if (o_tvalid && i_tready && o_tlast) last_1g_q <= o_us1g_beat_ready;
    hold <= (i_rst_n && o_tvalid && !i_tready) ? hold + 1 : 0;
    if (!i_rst_n) begin
      beats <= 0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (i_slot[s].valid && i_slot[s].burst_start) arrival_tq <= i_tag.bd_time.tq;
      end
      if (o_tvalid && i_tready) beats <= o_tlast ? 0 : beats + 1;
    end
  end

  // The timestamp lies before the wrap and the arrival after it
  c_rtt_over_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_msg_valid && arrival_tq < tq_t'(o_msg.rtt));

  c_msg_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_msg_valid && !i_msg_ready);

  c_report_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_rpt_valid && !i_rpt_ready);

  c_rst_mid_us_frame :
  cover property (@(posedge i_clk) !i_rst_n && rst_n_q && beats != 0);

  c_us_hold_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold == HOLD_LONG);

  c_longest_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && i_tready && o_tlast && beats == LONGEST_BEATS - 1);

  // MERGE ORDERS
  // Frames back to back on the client stream, so both sources had one waiting
  c_merge_1g_after_10g :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      first_beat && last_taken_q && !last_1g_q && o_us1g_beat_ready);

  c_merge_10g_after_1g :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      first_beat && last_taken_q && last_1g_q && !o_us1g_beat_ready);

  c_merge_msg_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) msg10_valid && i_msg1g_valid);

  c_shortest_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && i_tready && o_tlast && beats == SHORTEST_BEATS - 1 && o_tkeep == 16'h0FFF);

  // EVENTS
  c_ev_us_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_US_FRAME]);

  c_ev_us_crc8_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_US_CRC8_DROP]);

  c_ev_us_llid_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_US_LLID_DROP]);

  c_ev_us_fcs_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_US_FCS_DROP]);

  // The 10G coding drops come as a count
  c_ev_us_code_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_code_count != '0);

  c_code_count_three :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_code_count == 2'd3);

  c_ev_us_fec_marked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_US_FEC_MARKED]);

  c_ev_us_overflow_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_US_OVERFLOW_DROP]);

  c_ev_us_mpcp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_US_MPCP]);

  c_ev_us_mpcp_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_US_MPCP_DROP]);

endmodule

// DISCOVERY AND REGISTRATION
module bat_cover_disc
  import bat_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_msg_valid,
    input mpcp_msg_t              i_msg,
    input logic                   o_msg_ready,
    input logic                   o_req_valid,
    input grant_req_t             o_req,
    input logic                   i_req_ready,
    input logic                   o_reg_valid,
    input reg_desc_t              o_reg,
    input logic                   i_reg_ready,
    input logic      [LLID_N-1:0] o_llid_registered,
    input logic      [LLID_N-1:0] o_llid_active,
    input logic                   o_disc_hold,
    input logic                   i_hdereg_valid,
    input llid_t                  i_hdereg_llid,
    input logic                   o_hdereg_ready,
    input logic                   i_host_valid,
    input host_req_t              i_host,
    input evt_vec_t               o_evt
);

  typedef enum int {
    CAUSE_NONE,
    CAUSE_HOST,
    CAUSE_ONU,
    CAUSE_REFUSED,
    CAUSE_TIMEOUT,
    CAUSE_NO_ACK
  } cause_e;

  logic [LLID_N-1:0] host_asked;
  logic [LLID_N-1:0] onu_asked;
  logic [LLID_N-1:0] ack_refused;
  logic [LLID_N-1:0] was_registered;
  logic [LLID_N-1:0] was_released;  // deregistered since the reset
  logic hold_q;
  logic reused;
  cause_e cause;

  logic msg_taken;
  logic dereg_sent;
  assign msg_taken  = i_msg_valid && o_msg_ready;
  assign dereg_sent = o_reg_valid && i_reg_ready && o_reg.flags == REG_FLAG_DEREGISTER;

  always @(posedge i_clk) begin
    cause <= CAUSE_NONE;
    reused <= 1'b0;
    hold_q <= o_disc_hold;
    if (!i_rst_n) begin
      host_asked <= '0;
      onu_asked <= '0;
      ack_refused <= '0;
      was_registered <= '0;
      was_released <= '0;
    end else begin
      if (i_hdereg_valid && o_hdereg_ready && o_llid_active[i_hdereg_llid])
        host_asked[i_hdereg_llid] <= 1'b1;
      if (msg_taken && i_msg.kind == MSG_REG_REQ && i_msg.flags == REQ_FLAG_DEREGISTER)
        onu_asked[i_msg.llid] <= 1'b1;
      if (msg_taken && i_msg.kind == MSG_REG_ACK && i_msg.flags != ACK_FLAG_ACK)
        ack_refused[i_msg.llid] <= 1'b1;
      for (int llid = 0; llid < LLID_N; llid++) begin
        if (o_llid_registered[llid]) was_registered[llid] <= 1'b1;
      end
      if (o_reg_valid && i_reg_ready && o_reg.flags == REG_FLAG_REGISTER && was_released[o_reg.llid])
        reused <= 1'b1;
      if (dereg_sent) begin
        if (host_asked[o_reg.llid]) cause <= CAUSE_HOST;
        else if (onu_asked[o_reg.llid]) cause <= CAUSE_ONU;
        else if (ack_refused[o_reg.llid]) cause <= CAUSE_REFUSED;
        else if (was_registered[o_reg.llid]) cause <= CAUSE_TIMEOUT;
        else cause <= CAUSE_NO_ACK;
        host_asked[o_reg.llid] <= 1'b0;
        onu_asked[o_reg.llid] <= 1'b0;
        ack_refused[o_reg.llid] <= 1'b0;
        was_registered[o_reg.llid] <= 1'b0;
        was_released[o_reg.llid] <= 1'b1;
      end
    end
  end

  // DEREGISTRATION BY CAUSE
  c_dereg_host :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cause == CAUSE_HOST);

  c_dereg_onu_request :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cause == CAUSE_ONU);

  c_dereg_ack_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cause == CAUSE_REFUSED);

  c_dereg_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cause == CAUSE_TIMEOUT);

  c_dereg_no_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cause == CAUSE_NO_ACK);

  // REGISTRATION
  c_register_deny :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_valid && i_reg_ready && o_reg.flags == REG_FLAG_DENY);

  // An LLID handed out again once its quarantine has released it
  c_llid_reused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reused);

  // 1G DISCOVERY
  c_disc_window_1g :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && i_req_ready && o_req.disc && o_req.rate_1g);

  c_register_req_1g :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      msg_taken && i_msg.kind == MSG_REG_REQ && i_msg.disc && i_msg.rate_1g && i_msg.flags == REQ_FLAG_REGISTER);

  c_register_1g :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reg_valid && i_reg_ready && o_reg.flags == REG_FLAG_REGISTER && o_reg.rate_1g);

  c_request_in_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_valid && i_msg.kind == MSG_REG_REQ && o_disc_hold);

  c_hold_ends :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold_q && !o_disc_hold);

  c_report_meets_host :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_msg_valid && i_msg.kind == MSG_REPORT && i_host_valid && i_host.llid == i_msg.llid);

  // EVENTS
  c_ev_reg_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_REG_DONE]);

  c_ev_dereg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_DEREG]);

  c_ev_deny :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_DENY]);

endmodule

// GRANT PLACEMENT
module bat_cover_grant
  import bat_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_disc_valid,
    input logic       o_disc_ready,
    input logic       i_host_valid,
    input logic       o_host_ready,
    input tq_t        o_horizon,
    input logic       i_rtt_wr_valid,
    input logic       o_gate_valid,
    input gate_desc_t o_gate,
    input logic       i_gate_ready,
    input logic       o_win_valid,
    input win_t       o_win,
    input logic       i_win_pop,
    input logic       i_hwin_valid
);

  logic ahead_q;

  always @(posedge i_clk) begin
    if (!i_rst_n) ahead_q <= 1'b0;
    else ahead_q <= o_horizon != '0;
  end

  c_gate_two_grants :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_valid && i_gate_ready && o_gate.count == 3'd2);

  c_gate_three_grants :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_valid && i_gate_ready && o_gate.count == 3'd3);

  c_gate_four_placed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_valid && i_gate_ready && o_gate.count == 3'd4);

  c_discovery_meets_host :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_disc_valid && i_host_valid && o_disc_ready);

  // The schedule pointer fell behind localTime and was moved up
  c_schedule_caught_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ahead_q && o_horizon == '0);

  c_rtt_write_meets_host :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rtt_wr_valid && i_hwin_valid);

  c_window_over_wrap_placed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_win_valid && i_win_pop && o_win.stop < o_win.start);

  c_host_request_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_host_valid && !o_host_ready && !i_disc_valid);

endmodule

// REGISTER FILE
module bat_cover_regs
  import bat_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_presetn,
    input logic            i_psel,
    input logic            i_penable,
    input logic            i_pwrite,
    input logic     [15:0] i_paddr,
    input logic     [31:0] i_pwdata,
    input logic            o_pready,
    input logic            o_pslverr,
    input logic            o_irq,
    input logic            i_sweep_busy,
    input evt_vec_t        i_evt,
    input logic            i_rpt_valid,
    input logic            o_rpt_ready
);

  // Byte addresses of the map
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] ADDR_BD_TOL = 16'h0044;
  localparam logic [15:0] ADDR_DEREG = 16'h0078;
  localparam logic [15:0] ADDR_WINDOWS = 16'h1000;
  localparam int WINDOW_SHIFT = 10;  // one 1 KB window per table

  localparam int MOST_WAITS = 7;

  logic done;
  logic [3:0] window;
  logic in_window;
  logic [15:0] word_addr;
  logic irq_meets;
  int waits;

  assign done = i_psel && i_penable && o_pready;
  assign word_addr = {i_paddr[15:2], 2'b00};
  assign in_window = word_addr >= ADDR_WINDOWS && word_addr < 16'h2C00;
  assign window = 4'(word_addr >> WINDOW_SHIFT);

  // An event in the cycle of the W1C write of its own bit
  assign irq_meets = (i_pwdata[IRQ_REG_DONE] && i_evt[EV_REG_DONE]) || (i_pwdata[IRQ_DEREG] && i_evt[EV_DEREG])
      || (i_pwdata[IRQ_DENY] && i_evt[EV_DENY]) || (i_pwdata[IRQ_GATE_CANCEL] && i_evt[EV_DS_GATE_CANCEL])
      || (i_pwdata[IRQ_BURST_MISSED] && i_evt[EV_BURST_MISSED])
      || (i_pwdata[IRQ_BURST_UNEXPECTED] && i_evt[EV_BURST_UNEXPECTED])
      || (i_pwdata[IRQ_HGRANT_OVERFLOW] && i_evt[EV_HGRANT_OVERFLOW]);

  logic rst_n_q;
  logic presetn_q;
  logic pending_q;  // an access waiting for PREADY
  logic window_pending_q;

  always @(posedge i_clk) begin
    if (!i_presetn || !(i_psel && i_penable) || o_pready) waits <= 0;
    else waits <= waits + 1;
    rst_n_q <= i_rst_n;
    presetn_q <= i_presetn;
    pending_q <= i_presetn && i_psel && i_penable && !o_pready;
    window_pending_q <= i_presetn && i_psel && i_penable && !o_pready && in_window;
  end

  // RESETS
  c_apb_first_after_rst :
  cover property (@(posedge i_clk) i_rst_n && !rst_n_q && i_psel && !i_penable);

  c_apb_first_after_presetn :
  cover property (@(posedge i_clk) i_presetn && !presetn_q && i_psel && !i_penable);

  c_apb_in_rst :
  cover property (@(posedge i_clk) !i_rst_n && done);

  c_presetn_mid_access :
  cover property (@(posedge i_clk) !i_presetn && pending_q);

  c_presetn_cuts_window :
  cover property (@(posedge i_clk) !i_presetn && window_pending_q);

  // RAM WINDOWS
  c_window_llid_cfg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && !o_pslverr && in_window && window == 4'd4);

  c_window_llid_report :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && !o_pslverr && in_window && window == 4'd5);

  c_window_rtt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && !o_pslverr && in_window && window == 4'd6);

  c_window_onu_mac_lo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && !o_pslverr && in_window && window == 4'd7);

  c_window_onu_mac_hi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && !o_pslverr && in_window && window == 4'd8);

  c_window_last_seen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && !o_pslverr && in_window && window == 4'd9);

  c_window_llid_state :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && !o_pslverr && in_window && window == 4'd10);

  c_window_in_sweep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && o_pslverr && in_window && i_sweep_busy);

  c_window_most_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && in_window && waits >= MOST_WAITS);

  // FLOP REGISTERS
  c_undefined_address :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && o_pslverr && !in_window);

  c_w1c_meets_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done && i_pwrite && word_addr == ADDR_IRQ_STATUS && irq_meets);

  c_bd_tol_clamped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done && i_pwrite && word_addr == ADDR_BD_TOL && i_pwdata[3:0] > 4'(BD_TOL_MAX));

  c_dereg_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && i_pwrite && word_addr == ADDR_DEREG && o_pslverr);

  c_report_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rpt_valid && !o_rpt_ready);

  c_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_irq);

  c_ev_hgrant_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt[EV_HGRANT_OVERFLOW]);

endmodule

// PORT COUNTERS
module bat_cover_stats_port
  import bat_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input evt_vec_t i_evt,
    input logic     i_clear
);

  c_clear_meets_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && i_evt != '0);

endmodule

module bat_cover_us_sync_align (
    input logic i_clk,
    input logic i_rst_n,
    input logic cut_pair
);

  c_cut_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cut_pair);

endmodule

// BINDS
bind bat_olt bat_cover u_cover (.*);
bind bat_ds_mac bat_cover_ds_mac u_cover_ds_mac (.*);
bind bat_ds_pcs bat_cover_ds_pcs u_cover_ds_pcs (.*);
bind bat_us_sync bat_cover_us_sync u_cover_us_sync (.*);
bind bat_us_sync_align bat_cover_us_sync_align u_cover_us_sync_align (.*);
bind bat_us_fec bat_cover_us_fec u_cover_us_fec (.*);
bind bat_us_mac bat_cover_us_mac u_cover_us_mac (.*);
bind bat_disc bat_cover_disc u_cover_disc (.*);
bind bat_grant bat_cover_grant u_cover_grant (.*);
bind bat_regs bat_cover_regs u_cover_regs (.*);
bind bat_stats_port bat_cover_stats_port u_cover_stats_port (.*);
