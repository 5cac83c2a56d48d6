// Codeword tracker: lane, block index and framing of each upstream block.
module bat_us_fec_track
  import bat_pkg::*;
#(
    parameter int INDEX_W = 5,
    parameter int SEQ_W   = 2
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
    output logic [SLOTS-1:0][  SEQ_W-1:0] o_seq,     // codeword count of its lane

    // Per lane, for the codeword open in that lane
    output logic [1:0] o_done,       // fourth parity block arrived
    output logic [1:0] o_bad,        // framing broken or cut
    output logic [1:0] o_end_parity  // burst ended on one of its parity blocks
);

  typedef enum logic {
    PH_DATA,
    PH_PARITY
  } phase_e;

  logic open_r;
  phase_e phase_r;
  logic [INDEX_W-1:0] index_r;
  logic [1:0] parity_r;
  logic lane_r;
  logic [1:0][SEQ_W-1:0] seq_r;

  logic open_nxt;
  phase_e phase_nxt;
  logic [INDEX_W-1:0] index_nxt;
  logic [1:0] parity_nxt;
  logic lane_nxt;
  logic [1:0][SEQ_W-1:0] seq_nxt;

  // SLOTS IN ORDER
  always_comb begin
    open_nxt = open_r;
    phase_nxt = phase_r;
    index_nxt = index_r;
    parity_nxt = parity_r;
    lane_nxt = lane_r;
    seq_nxt = seq_r;
    o_member = '0;
    o_start = '0;
    o_lane = '0;
    o_index = '0;
    o_seq = '0;
    o_done = '0;
    o_bad = '0;
    o_end_parity = '0;

    for (int s = 0; s < SLOTS; s++) begin
      if (i_valid[s]) begin
        if (i_cw_start[s]) begin
          if (open_nxt) o_bad[lane_nxt] = 1'b1;
          open_nxt = 1'b1;
          phase_nxt = PH_DATA;
          index_nxt = '0;
          parity_nxt = '0;
          lane_nxt = !lane_nxt;
          seq_nxt[lane_nxt] = seq_nxt[lane_nxt] + 1'b1;
          o_start[s] = 1'b1;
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
            if (i_kind[s] == BK_PARITY) o_end_parity[lane_nxt] = 1'b1;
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
      seq_r    <= '0;
    end else begin
      open_r   <= open_nxt;
      phase_r  <= phase_nxt;
      index_r  <= index_nxt;
      parity_r <= parity_nxt;
      lane_r   <= lane_nxt;
      seq_r    <= seq_nxt;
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
        {i_kind[s], i_cw_start[s], i_burst_end[s]}
    ))
    else $error("bat_us_fec_track: unknown control field on a valid block");
  end
`endif

endmodule
