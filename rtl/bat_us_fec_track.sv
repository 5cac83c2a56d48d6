// Codeword tracker: lane choice, block index and framing of each upstream block.
module bat_us_fec_track
  import bat_pkg::*;
#(
    parameter int INDEX_W      = 5,
    parameter int SEQ_W        = 2,
    parameter bit ADMIT        = 1'b1,  // refuse codewords whose lane is still taken
    parameter int REUSE_CYCLES = 17     // least spacing of a lane's first pairs
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic      [SLOTS-1:0] i_valid,
    input blk_kind_e [SLOTS-1:0] i_kind,
    input logic      [SLOTS-1:0] i_cw_start,
    input logic      [SLOTS-1:0] i_burst_end,
    input logic      [SLOTS-1:0] i_refuse,     // a codeword starting in the slot is not decoded

    // Per slot
    output logic [SLOTS-1:0]              o_member,  // block of a decoded codeword
    output logic [SLOTS-1:0]              o_start,   // its first block
    output logic [SLOTS-1:0]              o_skip,    // first block of a codeword left undecoded
    output logic [SLOTS-1:0]              o_lane,
    output logic [SLOTS-1:0][INDEX_W-1:0] o_index,
    output logic [SLOTS-1:0][  SEQ_W-1:0] o_seq,     // codeword count of its lane

    // Per lane, for the codeword open in that lane
    output logic [1:0] o_done,  // fourth parity block arrived
    output logic [1:0] o_bad    // framing broken or cut
);

  typedef enum logic {
    PH_DATA,
    PH_PARITY
  } phase_e;

  localparam int AGE_W = $clog2(REUSE_CYCLES + 1);

  logic open_r;
  phase_e phase_r;
  logic [INDEX_W-1:0] index_r;
  logic [1:0] parity_r;
  logic lane_r;  // lane of the latest decoded codeword
  logic [1:0][SEQ_W-1:0] seq_r;
  logic [1:0][AGE_W-1:0] age_r;  // cycles since each lane's latest first pair, saturating

  logic open_nxt;
  phase_e phase_nxt;
  logic [INDEX_W-1:0] index_nxt;
  logic [1:0] parity_nxt;
  logic lane_nxt;
  logic [1:0][SEQ_W-1:0] seq_nxt;
  logic [1:0][AGE_W-1:0] age_nxt;
  logic [SLOTS-1:0] first_cycle_end;
  logic [1:0] taken;
  logic [1:0] taken_slot1;
  logic lane_try;
  logic admit;

  // A codeword whose burst ends within its first cycle holds at most two
  // blocks and cannot pass, so it leaves the lanes to the codewords behind it.
  assign first_cycle_end[0] = i_burst_end[0] || (i_valid[1] && !i_cw_start[1] && i_burst_end[1]);
  assign first_cycle_end[1] = i_burst_end[1];

  // SLOTS IN ORDER
  // A codeword's first pair is s cycles after this cycle when it starts in
  // slot s, so its lane is free when the lane's age plus s reaches REUSE_CYCLES.
  always_comb begin
    open_nxt = open_r;
    phase_nxt = phase_r;
    index_nxt = index_r;
    parity_nxt = parity_r;
    lane_nxt = lane_r;
    seq_nxt = seq_r;
    taken = '0;
    taken_slot1 = '0;
    lane_try = 1'b0;
    admit = 1'b0;
    o_member = '0;
    o_start = '0;
    o_skip = '0;
    o_lane = '0;
    o_index = '0;
    o_seq = '0;
    o_done = '0;
    o_bad = '0;

    for (int s = 0; s < SLOTS; s++) begin
      if (i_valid[s]) begin
        if (i_cw_start[s]) begin
          lane_try = !lane_nxt;
          admit = !i_refuse[s];
          if (ADMIT) begin
            admit = admit && !first_cycle_end[s]
                && (AGE_W + 1)'(age_r[lane_try]) + (AGE_W + 1)'(s) >= (AGE_W + 1)'(REUSE_CYCLES);
          end
          if (open_nxt) o_bad[lane_nxt] = 1'b1;
          open_nxt = 1'b0;
          if (admit) begin
            open_nxt = 1'b1;
            phase_nxt = PH_DATA;
            index_nxt = '0;
            parity_nxt = '0;
            lane_nxt = lane_try;
            seq_nxt[lane_nxt] = seq_nxt[lane_nxt] + 1'b1;
            taken[lane_nxt] = 1'b1;
            taken_slot1[lane_nxt] = s == 1;
            o_start[s] = 1'b1;
          end else begin
            o_skip[s] = 1'b1;
          end
        end

        o_member[s] = open_nxt;
        o_lane[s] = lane_nxt;
        o_index[s] = index_nxt;
        o_seq[s] = seq_nxt[lane_nxt];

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
            if (open_nxt) o_bad[lane_nxt] = 1'b1;
            open_nxt = 1'b0;
          end

          index_nxt = index_nxt + 1'b1;
        end
      end
    end
  end

  // LANE AGES
  // A first pair in slot 1 comes in the next cycle, which then has age 0.
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      if (taken[l]) age_nxt[l] = taken_slot1[l] ? '0 : AGE_W'(1);
      else if (age_r[l] == AGE_W'(REUSE_CYCLES)) age_nxt[l] = age_r[l];
      else age_nxt[l] = age_r[l] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= 1'b0;
      phase_r  <= PH_DATA;
      index_r  <= '0;
      parity_r <= '0;
      lane_r   <= 1'b1;  // the first codeword takes lane 0
      seq_r    <= '0;
      age_r    <= {2{AGE_W'(REUSE_CYCLES)}};
    end else begin
      open_r   <= open_nxt;
      phase_r  <= phase_nxt;
      index_r  <= index_nxt;
      parity_r <= parity_nxt;
      lane_r   <= lane_nxt;
      seq_r    <= seq_nxt;
      age_r    <= age_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_one_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&(i_valid & i_cw_start)))
  else $error("bat_us_fec_track: two codeword starts in one cycle");

  a_member_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_member[0] && o_member[1] && o_lane[0] == o_lane[1]
      |-> o_index[1] == o_index[0] + 1'b1)
  else $error("bat_us_fec_track: block index skipped");

  for (genvar s = 0; s < SLOTS; s++) begin : g_known
    a_control_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[s] |-> !$isunknown(
        {i_kind[s], i_cw_start[s], i_burst_end[s], i_refuse[s]}
    ))
    else $error("bat_us_fec_track: unknown control field on a valid block");
  end
`endif

endmodule
