// Codeword tracker: lane, block index, codeword number and framing of each upstream block.
module bat_us_fec_track
  import bat_pkg::*;
#(
    parameter int INDEX_W = 5,
    parameter int ID_W    = 6,
    parameter int REUSE   = 17   // least spacing of a lane's first pairs
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic      [SLOTS-1:0] i_valid,
    input blk_kind_e [SLOTS-1:0] i_kind,
    input logic      [SLOTS-1:0] i_cw_start,
    input logic      [SLOTS-1:0] i_burst_end,

    // Per slot
    output logic [SLOTS-1:0]              o_member,  // block of an open codeword
    output logic [SLOTS-1:0]              o_start,   // its first block
    output logic [SLOTS-1:0]              o_lane,
    output logic [SLOTS-1:0][INDEX_W-1:0] o_index,
    output logic [SLOTS-1:0][   ID_W-1:0] o_id,      // codeword number
    output logic [SLOTS-1:0]              o_mark,    // burst ends on a parity block of o_id

    // Per lane, for the codeword open in that lane
    output logic [1:0] o_done,  // fourth parity block arrived
    output logic [1:0] o_bad,   // framing broken or cut

    // The codeword before the one starting is dropped from its lane
    output logic [      1:0]           o_drop,    // per slot
    output logic [SLOTS-1:0][ID_W-1:0] o_drop_id
);

  typedef enum logic {
    PH_DATA,
    PH_PARITY
  } phase_e;

  localparam int AGE_W = $clog2(REUSE + 1);

  logic open_r;
  phase_e phase_r;
  logic [INDEX_W-1:0] index_r;
  logic [1:0] parity_r;
  logic lane_r;  // lane of the latest codeword
  logic [ID_W-1:0] id_r;  // number of the next codeword
  logic [1:0][AGE_W-1:0] age_r;  // cycles since each lane's latest first pair, saturating

  logic open_nxt;
  phase_e phase_nxt;
  logic [INDEX_W-1:0] index_nxt;
  logic [1:0] parity_nxt;
  logic lane_nxt;
  logic [ID_W-1:0] id_nxt;
  logic [ID_W-1:0] cur_id;
  logic [1:0][AGE_W:0] age;  // in this cycle, after earlier slots
  logic [1:0] took;
  logic [1:0] took_slot1;
  logic other;
  logic free;

  // SLOTS IN ORDER
  // A first pair in slot s of this cycle is s cycles after this cycle's, so a
  // lane is free when its age plus s reaches REUSE. The new codeword takes the
  // lane the latest one did not, if that lane is free and the latest one's
  // first pair was earlier. Otherwise it takes the latest one's lane, and the
  // latest one, whose syndromes cannot be complete yet, is dropped.
  always_comb begin
    open_nxt = open_r;
    phase_nxt = phase_r;
    index_nxt = index_r;
    parity_nxt = parity_r;
    lane_nxt = lane_r;
    id_nxt = id_r;
    cur_id = id_r - 1'b1;
    for (int l = 0; l < 2; l++) age[l] = {1'b0, age_r[l]};
    took = '0;
    took_slot1 = '0;
    other = 1'b0;
    free = 1'b0;
    o_member = '0;
    o_start = '0;
    o_lane = '0;
    o_index = '0;
    o_id = '0;
    o_mark = '0;
    o_done = '0;
    o_bad = '0;
    o_drop = '0;
    o_drop_id = '0;

    for (int s = 0; s < SLOTS; s++) begin
      if (i_valid[s]) begin
        if (i_cw_start[s]) begin
          other = !lane_nxt;
          free = age[other] + (AGE_W + 1)'(s) >= (AGE_W + 1)'(REUSE)
              && age[lane_nxt] + (AGE_W + 1)'(s) >= (AGE_W + 1)'(1);
          if (free) begin
            if (open_nxt) o_bad[lane_nxt] = 1'b1;
            lane_nxt = other;
          end else begin
            // The dropped codeword's pulses of this cycle would land on the new one
            o_done[lane_nxt] = 1'b0;
            o_bad[lane_nxt] = 1'b0;
            o_drop[s] = 1'b1;
            o_drop_id[s] = cur_id;
          end
          age[lane_nxt] = '0;
          took[lane_nxt] = 1'b1;
          took_slot1[lane_nxt] = s == 1;
          open_nxt = 1'b1;
          phase_nxt = PH_DATA;
          index_nxt = '0;
          parity_nxt = '0;
          cur_id = id_nxt;
          id_nxt = id_nxt + 1'b1;
          o_start[s] = 1'b1;
        end

        o_member[s] = open_nxt;
        o_lane[s] = lane_nxt;
        o_index[s] = index_nxt;
        o_id[s] = cur_id;

        if (open_nxt) begin
          case (i_kind[s])
            BK_DATA: begin
              if (phase_nxt != PH_DATA || index_nxt >= INDEX_W'(CW_DATA)) o_bad[lane_nxt] = 1'b1;
            end
            BK_LAST_DATA: begin
              if (phase_nxt != PH_DATA || index_nxt >= INDEX_W'(CW_DATA)) o_bad[lane_nxt] = 1'b1;
              phase_nxt = PH_PARITY;
            end
            default: begin
              if (phase_nxt != PH_PARITY) o_bad[lane_nxt] = 1'b1;
              phase_nxt = PH_PARITY;
              if (parity_nxt == 2'(CW_PAR - 1)) begin
                o_done[lane_nxt] = 1'b1;
                open_nxt = 1'b0;
              end
              parity_nxt = parity_nxt + 1'b1;
            end
          endcase

          if (i_burst_end[s]) begin
            if (i_kind[s] == BK_PARITY) o_mark[s] = 1'b1;
            if (open_nxt) o_bad[lane_nxt] = 1'b1;
            open_nxt = 1'b0;
          end

          index_nxt = index_nxt + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= 1'b0;
      phase_r  <= PH_DATA;
      index_r  <= '0;
      parity_r <= '0;
      lane_r   <= 1'b1;  // the first codeword takes lane 0
      id_r     <= '0;
      age_r    <= {2{AGE_W'(REUSE)}};
    end else begin
      open_r   <= open_nxt;
      phase_r  <= phase_nxt;
      index_r  <= index_nxt;
      parity_r <= parity_nxt;
      lane_r   <= lane_nxt;
      id_r     <= id_nxt;
      for (int l = 0; l < 2; l++) begin
        // A first pair in slot 1 is in the next cycle, so its age there is 0
        if (took[l]) age_r[l] <= took_slot1[l] ? '0 : AGE_W'(1);
        else if (age_r[l] != AGE_W'(REUSE)) age_r[l] <= age_r[l] + 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_one_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&(i_valid & i_cw_start)))
  else $error("bat_us_fec_track: two codeword starts in one cycle");

  a_member_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_member[0] && o_member[1] && o_lane[0] == o_lane[1] && !o_start[1]
      |-> o_index[1] == o_index[0] + 1'b1)
  else $error("bat_us_fec_track: block index skipped");

  for (genvar s = 0; s < SLOTS; s++) begin : g_known
    a_control_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[s] |-> !$isunknown(
        {i_kind[s], i_cw_start[s], i_burst_end[s]}
    ))
    else $error("bat_us_fec_track: unknown control field on a valid block");
  end
`endif

endmodule
