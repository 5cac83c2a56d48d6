// Downstream PCS: 64B/66B, idle deletion, scrambler, FEC buffer and parity insertion.
module bat_ds_pcs
  import bat_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_sweep_busy,
    input  xgmii_blk_t [SLOTS-1:0] i_xgmii,
    input  ds_side_t   [SLOTS-1:0] i_side,
    output logic       [PMA_W-1:0] o_pma_data,
    output logic                   o_pma_laser_en,
    output logic                   o_fatal,
    output evt_vec_t               o_evt
);

  // FEC buffer
  localparam int BUF_DEPTH = 64;
  localparam int BANK_DEPTH = BUF_DEPTH / SLOTS;
  localparam int BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int OCC_W = $clog2(BUF_DEPTH + 1);
  // Occupancy with a zero deficit: a block is read one cycle after it is
  // written, so both blocks of a cycle sit in the buffer for that cycle.
  localparam int BUF_BASE = 2;

  // Codeword position and deletion deficit
  localparam int POS_W = 5;
  localparam int DEFICIT_W = 7;
  localparam logic [POS_W-1:0] POS_LAST_DATA = POS_W'(CW_DATA - 1);
  localparam logic [POS_W-1:0] POS_LAST = POS_W'(CW_BLKS - 1);

  // Pipeline: encode, delete, scramble, buffer write, buffer read, then a
  // delay line, then the output register. The delay line pads the /S/ block
  // latency to L_DS_CYCLES, and the encoder finishes two cycles before the
  // first parity block of its codeword is due.
  localparam int FRONT_STAGES = 6;
  localparam int DELAY_STAGES = L_DS_CYCLES - FRONT_STAGES;

  localparam logic [BLK_W-1:0] IDLE_BLOCK = {56'h0, 8'h1E, SH_CTRL};

  // ENCODE
  logic [SLOTS-1:0][BLK_W-1:0] enc_blk;
  logic [SLOTS-1:0] enc_idle;
  logic [SLOTS-1:0] enc_start;

  for (genvar s = 0; s < SLOTS; s++) begin : g_enc
    bat_ds_pcs_enc u_enc (
        .i_xgmii(i_xgmii[s]),
        .o_blk  (enc_blk[s]),
        .o_idle (enc_idle[s]),
        .o_start(enc_start[s])
    );
  end

  logic started_r;
  logic fatal_r;
  logic e_live_r;
  logic [SLOTS-1:0][BLK_W-1:0] e_blk_r;
  logic [SLOTS-1:0] e_idle_r;
  logic [SLOTS-1:0] e_start_r;
  ds_side_t [SLOTS-1:0] e_side_r;

  // Codewords start with the first block after the sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      e_live_r  <= 1'b0;
      e_side_r  <= '0;
    end else begin
      if (!i_sweep_busy) started_r <= 1'b1;
      e_live_r <= started_r || !i_sweep_busy;
      e_side_r <= i_side;
    end
  end

  always_ff @(posedge i_clk) begin
    e_blk_r   <= enc_blk;
    e_idle_r  <= enc_idle;
    e_start_r <= enc_start;
  end

  // IDLE DELETION AND COMPACTION
  // Slot 0 is decided first, so a 27th block in slot 0 can already have an
  // idle in slot 1 deleted.
  typedef struct packed {
    logic                 keep;
    logic [POS_W-1:0]     pos;      // after the block
    logic [DEFICIT_W-1:0] deficit;
  } cw_step_t;

  function automatic cw_step_t cw_step(input logic [POS_W-1:0] pos,
                                       input logic [DEFICIT_W-1:0] deficit, input logic idle);
    cw_step_t next;
    next.keep = !(idle && deficit != '0);
    next.pos = pos;
    next.deficit = deficit;
    if (!next.keep) begin
      next.deficit = deficit - 1'b1;
    end else if (pos == POS_LAST_DATA) begin
      next.pos = '0;
      next.deficit = deficit + DEFICIT_W'(CW_PAR);
    end else begin
      next.pos = pos + 1'b1;
    end
    return next;
  endfunction

  logic [POS_W-1:0] pos_r;
  logic [DEFICIT_W-1:0] deficit_r;
  cw_step_t first_step;
  cw_step_t last_step;
  logic [SLOTS-1:0][POS_W-1:0] pos_at;  // before the block in slot s
  logic [SLOTS-1:0][DEFICIT_W-1:0] deficit_at;
  logic [SLOTS-1:0] keep;
  logic [1:0] keep_count;
  logic [SLOTS-1:0][BLK_W-1:0] packed_blk;
  logic [SLOTS-1:0] packed_sop;
  logic [SLOTS-1:0][5:0] packed_bound;

  assign first_step = cw_step(pos_r, deficit_r, e_idle_r[0]);
  assign last_step = cw_step(first_step.pos, first_step.deficit, e_idle_r[1]);
  assign pos_at = {first_step.pos, pos_r};
  assign deficit_at = {first_step.deficit, deficit_r};
  assign keep = {SLOTS{e_live_r}} & {last_step.keep, first_step.keep};

  always_comb begin
    keep_count = {1'b0, keep[0]} + {1'b0, keep[1]};
    packed_blk = e_blk_r;
    packed_sop[0] = e_side_r[0].sop && keep[0];
    packed_sop[1] = e_side_r[1].sop;
    packed_bound[0] = e_side_r[0].bound;
    packed_bound[1] = e_side_r[1].bound;
    if (!keep[0]) begin
      packed_blk[0]   = e_blk_r[1];
      packed_sop[0]   = e_side_r[1].sop && keep[1];
      packed_bound[0] = e_side_r[1].bound;
    end
    if (keep_count != 2'd2) packed_sop[1] = 1'b0;
  end

  logic c_live_r;
  logic [1:0] c_count_r;
  logic [SLOTS-1:0][BLK_W-1:0] c_blk_r;
  logic [SLOTS-1:0] c_sop_r;
  logic [SLOTS-1:0][5:0] c_bound_r;

  // After an overflow every block is an idle and none is deleted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r     <= '0;
      deficit_r <= '0;
      c_live_r  <= 1'b0;
      c_count_r <= '0;
      c_sop_r   <= '0;
    end else if (fatal_r) begin
      c_live_r  <= 1'b1;
      c_count_r <= 2'd2;
      c_sop_r   <= '0;
    end else begin
      if (e_live_r) begin
        pos_r     <= last_step.pos;
        deficit_r <= last_step.deficit;
      end
      c_live_r  <= e_live_r;
      c_count_r <= keep_count;
      c_sop_r   <= packed_sop;
    end
  end

  always_ff @(posedge i_clk) begin
    c_blk_r   <= fatal_r ? {SLOTS{IDLE_BLOCK}} : packed_blk;
    c_bound_r <= packed_bound;
  end

  // SCRAMBLER
  // state[57] is the latest scrambled bit, so the state after a block is the
  // top 58 bits of its scrambled payload.
  function automatic logic [63:0] scramble(input logic [SCR_W-1:0] state, input logic [63:0] data);
    logic [SCR_W+63:0] history;
    history = {64'h0, state};
    for (int i = 0; i < 64; i++) history[SCR_W+i] = data[i] ^ history[i+SCR_W-39] ^ history[i];
    return history[SCR_W+63:SCR_W];
  endfunction

  logic [SCR_W-1:0] scr_r;
  logic [SLOTS-1:0][63:0] scr_payload;
  logic [SCR_W-1:0] scr_nxt;

  always_comb begin
    scr_payload[0] = scramble(scr_r, c_blk_r[0][BLK_W-1:2]);
    scr_payload[1] = scramble(scr_payload[0][63:64-SCR_W], c_blk_r[1][BLK_W-1:2]);
    case (c_count_r)
      2'd1: scr_nxt = scr_payload[0][63:64-SCR_W];
      2'd2: scr_nxt = scr_payload[1][63:64-SCR_W];
      default: scr_nxt = scr_r;
    endcase
  end

  logic s_live_r;
  logic [1:0] s_count_r;
  logic [SLOTS-1:0][BLK_W-1:0] s_blk_r;
  logic [SLOTS-1:0] s_sop_r;
  logic [SLOTS-1:0][5:0] s_bound_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scr_r     <= DS_SCR_SEED;
      s_live_r  <= 1'b0;
      s_count_r <= '0;
      s_sop_r   <= '0;
    end else begin
      if (c_live_r) scr_r <= scr_nxt;
      s_live_r  <= c_live_r;
      s_count_r <= c_live_r ? c_count_r : 2'd0;
      s_sop_r   <= c_sop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      s_blk_r[s] <= {scr_payload[s], c_blk_r[s][1:0]};
    end
    s_bound_r <= c_bound_r;
  end

  // LINE SCHEDULE
  // line_pos_r is the codeword position of the slot-0 block read this cycle,
  // six cycles ahead of the output.
  logic r_live_r;
  logic [POS_W-1:0] line_pos_r;
  logic [SLOTS-1:0][POS_W-1:0] slot_pos;
  logic [SLOTS-1:0] slot_data;
  logic [1:0] read_count;

  always_comb begin
    slot_pos[0] = line_pos_r;
    slot_pos[1] = (line_pos_r == POS_LAST) ? '0 : line_pos_r + 1'b1;
    for (int s = 0; s < SLOTS; s++) slot_data[s] = r_live_r && slot_pos[s] < POS_W'(CW_DATA);
    read_count = {1'b0, slot_data[0]} + {1'b0, slot_data[1]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_live_r   <= 1'b0;
      line_pos_r <= '0;
    end else begin
      r_live_r <= s_live_r;
      if (r_live_r) begin
        line_pos_r <= (slot_pos[1] == POS_LAST) ? '0 : slot_pos[1] + 1'b1;
      end
    end
  end

  // FEC BUFFER
  // Block n of the stream goes to bank n[0], row n[5:1], so the two blocks
  // of a cycle always fall in different banks.
  logic [BUF_PTR_W-1:0] wr_ptr_r;
  logic [BUF_PTR_W-1:0] rd_ptr_r;
  logic [OCC_W-1:0] occ_r;
  logic [5:0] bound_r;
  logic [1:0] write_count;
  logic [OCC_W:0] occ_after;
  logic overflow;
  logic [SLOTS-1:0][BUF_PTR_W-1:0] wr_index;
  logic [SLOTS-1:0][BUF_PTR_W-1:0] rd_index;
  logic [SLOTS-1:0][BLK_W-1:0] bank_out;
  logic [SLOTS-1:0][BLK_W-1:0] read_blk;

  assign write_count = (s_live_r && !fatal_r) ? s_count_r : 2'd0;
  assign occ_after = {1'b0, occ_r} + (OCC_W + 1)'(write_count) - (OCC_W + 1)'(read_count);
  assign overflow = !fatal_r && occ_after > (OCC_W + 1)'(BUF_DEPTH);

  always_comb begin
    for (int lane = 0; lane < SLOTS; lane++) begin
      wr_index[lane] = wr_ptr_r + BUF_PTR_W'(lane);
      rd_index[lane] = rd_ptr_r + BUF_PTR_W'(lane);
    end
  end

  // Each bank takes the lane whose block falls in it, for writes and reads
  for (genvar bank = 0; bank < SLOTS; bank++) begin : g_bank
    logic [BLK_W-1:0] mem[BANK_DEPTH];
    logic wr_lane;
    logic rd_lane;
    logic wr_en;

    assign wr_lane = wr_ptr_r[0] != bank[0];
    assign rd_lane = rd_ptr_r[0] != bank[0];
    assign wr_en   = 2'(wr_lane) < write_count;

    always_ff @(posedge i_clk) begin
      if (wr_en) mem[wr_index[wr_lane][BUF_PTR_W-1:1]] <= s_blk_r[wr_lane];
    end

    assign bank_out[bank] = mem[rd_index[rd_lane][BUF_PTR_W-1:1]];
  end

  always_comb begin
    read_blk[0] = bank_out[rd_ptr_r[0]];
    read_blk[1] = bank_out[!rd_ptr_r[0]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      occ_r    <= '0;
      bound_r  <= '0;
    end else if (!fatal_r && !overflow) begin
      wr_ptr_r <= wr_ptr_r + BUF_PTR_W'(write_count);
      rd_ptr_r <= rd_ptr_r + BUF_PTR_W'(read_count);
      occ_r    <= OCC_W'(occ_after);
      for (int lane = 0; lane < SLOTS; lane++) begin
        if (2'(lane) < write_count && s_sop_r[lane]) bound_r <= s_bound_r[lane];
      end
    end
  end

  // OVERFLOW
  logic fatal_evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fatal_r     <= 1'b0;
      fatal_evt_r <= 1'b0;
    end else begin
      fatal_evt_r <= overflow;
      if (overflow) fatal_r <= 1'b1;
    end
  end

  assign o_fatal = fatal_r;

  always_comb begin
    o_evt = '0;
    o_evt[EV_FEC_BUF_FATAL] = fatal_evt_r;
  end

  // READ STAGE
  typedef struct packed {
    logic             live;
    logic             data;
    logic [1:0]       parity;  // parity block index when not data
    logic [BLK_W-1:0] blk;
  } line_slot_t;

  line_slot_t [SLOTS-1:0] rd_slot;
  line_slot_t [SLOTS-1:0] rd_slot_r;
  logic [SLOTS-1:0] rd_first_r;
  logic [SLOTS-1:0] rd_last_r;

  // A data block in slot 1 is the first block read when slot 0 is parity
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      rd_slot[s].live   = r_live_r;
      rd_slot[s].data   = slot_data[s];
      rd_slot[s].parity = 2'(slot_pos[s] - POS_W'(CW_DATA));
    end
    rd_slot[0].blk = read_blk[0];
    rd_slot[1].blk = slot_data[0] ? read_blk[1] : read_blk[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_slot_r  <= '0;
      rd_first_r <= '0;
      rd_last_r  <= '0;
    end else begin
      rd_slot_r <= rd_slot;
      for (int s = 0; s < SLOTS; s++) begin
        rd_first_r[s] <= slot_data[s] && slot_pos[s] == '0;
        rd_last_r[s]  <= slot_data[s] && slot_pos[s] == POS_LAST_DATA;
      end
    end
  end

  // RS ENCODER
  logic [RS_PAR-1:0][7:0] parity;
  logic parity_done;
  logic [SLOTS-1:0] rd_data;
  logic [SLOTS-1:0][BLK_W-1:0] rd_blk;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      rd_data[s] = rd_slot_r[s].data;
      rd_blk[s]  = rd_slot_r[s].blk;
    end
  end

  bat_rs_enc u_rs_enc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (rd_data),
      .i_blk   (rd_blk),
      .i_first (rd_first_r),
      .i_last  (rd_last_r),
      .o_parity(parity),
      .o_done  (parity_done)
  );

  // DELAY LINE
  line_slot_t [DELAY_STAGES-1:0][SLOTS-1:0] delay_r;
  line_slot_t [SLOTS-1:0] out_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r <= '0;
    end else begin
      delay_r[0] <= rd_slot_r;
      for (int stage = 1; stage < DELAY_STAGES; stage++) delay_r[stage] <= delay_r[stage-1];
    end
  end

  assign out_slot = delay_r[DELAY_STAGES-1];

  // OUTPUT
  // After an overflow the scrambled idles bypass the buffer and parity.
  logic [SLOTS-1:0][BLK_W-1:0] line_blk;

  function automatic logic [BLK_W-1:0] parity_block(input logic [1:0] index,
                                                    input logic [RS_PAR-1:0][7:0] symbols);
    logic [63:0] payload;
    for (int i = 0; i < 8; i++) payload[8*i+:8] = symbols[8*index+i];
    return {payload, (index == 2'd1 || index == 2'd2) ? SH_PAR1 : SH_PAR0};
  endfunction

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      if (fatal_r) line_blk[s] = s_blk_r[s];
      else if (!out_slot[s].live) line_blk[s] = IDLE_BLOCK;
      else if (out_slot[s].data) line_blk[s] = out_slot[s].blk;
      else line_blk[s] = parity_block(out_slot[s].parity, parity);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pma_data     <= {SLOTS{IDLE_BLOCK}};
      o_pma_laser_en <= 1'b0;
    end else begin
      o_pma_data     <= line_blk;
      o_pma_laser_en <= out_slot[0].live || fatal_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Parity of a codeword must be complete before its first parity block and
  // must not be replaced before its last one has left.
  logic parity_pending_r;
  logic [SLOTS-1:0] out_parity;
  logic out_parity_last;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) out_parity[s] = out_slot[s].live && !out_slot[s].data;
    out_parity_last = (out_parity[0] && out_slot[0].parity == 2'd3) ||
        (out_parity[1] && out_slot[1].parity == 2'd3);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) parity_pending_r <= 1'b0;
    else if (parity_done) parity_pending_r <= 1'b1;
    else if (out_parity_last) parity_pending_r <= 1'b0;
  end

  a_parity_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fatal_r)
      |out_parity |-> parity_pending_r || parity_done)
  else $error("bat_ds_pcs: parity block leaves before the encoder finished");

  a_parity_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fatal_r)
      parity_done |-> !parity_pending_r)
  else $error("bat_ds_pcs: parity replaced before it left");

  // MAC Control must start every frame with a zero deficit at its predicted phase
  for (genvar s = 0; s < SLOTS; s++) begin : g_sop_check
    a_sop_deficit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || fatal_r)
        e_live_r && e_side_r[s].sop |-> deficit_at[s] == '0)
    else $error("bat_ds_pcs: /S/ in slot %0d with deficit %0d", s, deficit_at[s]);

    a_sop_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || fatal_r)
        e_live_r && e_side_r[s].sop |-> pos_at[s] == e_side_r[s].phase)
    else
      $error(
          "bat_ds_pcs: /S/ in slot %0d at position %0d, predicted %0d",
          s,
          pos_at[s],
          e_side_r[s].phase
      );

    a_sop_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || fatal_r)
        e_live_r && e_side_r[s].sop |-> e_start_r[s])
    else $error("bat_ds_pcs: sideband /S/ on a block that is not a start");
  end

  a_occupancy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fatal_r)
      occ_r <= OCC_W'(BUF_BASE) + OCC_W'(bound_r))
  else $error("bat_ds_pcs: FEC buffer holds %0d, bound %0d + %0d", occ_r, BUF_BASE, bound_r);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow)
  else $error("bat_ds_pcs: FEC buffer overflow");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fatal_r) occ_r >= OCC_W'(read_count))
  else $error("bat_ds_pcs: line read a block that was not written");

  a_sweep_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> !i_sweep_busy)
  else $error("bat_ds_pcs: sweep after the codeword stream started");

  // The buffer overflows, and the deficit freezes, long before it can wrap
  a_deficit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fatal_r)
      deficit_r <= DEFICIT_W'(2 ** DEFICIT_W - 1 - CW_PAR))
  else $error("bat_ds_pcs: deficit %0d about to wrap", deficit_r);
`endif

endmodule
