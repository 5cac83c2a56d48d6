// One decoder lane: syndromes, riBM solver, Chien/Forney and the correction store.
module bat_us_fec_lane
  import bat_pkg::*;
#(
    parameter int INDEX_W       = 5,
    parameter int SEQ_W         = 2,
    parameter int DECIDE_CYCLES = 53,  // first pair to verdict
    parameter int REUSE_CYCLES  = 17   // least spacing of first pairs
) (
    input logic i_clk,
    input logic i_rst_n,

    // Blocks of this lane's codeword
    input logic      [SLOTS-1:0]                i_member,
    input logic      [SLOTS-1:0][FEC_BLK_W-1:0] i_code,
    input blk_kind_e [SLOTS-1:0]                i_kind,
    input logic      [SLOTS-1:0][  INDEX_W-1:0] i_index,
    input logic      [SLOTS-1:0]                i_start,
    input logic      [SEQ_W-1:0]                i_seq,     // of the codeword starting
    input logic                                 i_done,
    input logic                                 i_bad,

    // Correction mask of a data block, by block index
    input  logic [SLOTS-1:0][  INDEX_W-1:0] i_rd_index,
    output logic [SLOTS-1:0][FEC_BLK_W-1:0] o_rd_mask,

    // Verdict of the latest codeword
    output logic             o_dec_held,  // a verdict has been reached since reset
    output logic             o_pass,
    output logic [      4:0] o_symbols,
    output logic [SEQ_W-1:0] o_seq
);

  localparam int SYM_W = 8;
  localparam int MASK_SYMS = 220;  // data symbols of a full codeword
  localparam int MASK_W = MASK_SYMS * SYM_W;
  localparam int GROUP_SYMS = 16;

  typedef struct packed {
    logic [INDEX_W-1:0] data_blocks;
    logic               frame_ok;
    logic [SEQ_W-1:0]   seq;
  } info_t;

  // SYNDROMES
  logic pair;
  logic pair_first;
  logic pair_last;
  logic [INDEX_W-1:0] data_blocks;
  logic syn_valid;
  logic [RS_PAR-1:0][7:0] syn;

  bat_us_fec_syn #(
      .INDEX_W(INDEX_W)
  ) u_syn (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_member     (i_member),
      .i_code       (i_code),
      .i_kind       (i_kind),
      .i_index      (i_index),
      .i_start      (i_start),
      .o_pair       (pair),
      .o_pair_first (pair_first),
      .o_pair_last  (pair_last),
      .o_data_blocks(data_blocks),
      .o_valid      (syn_valid),
      .o_syn        (syn)
  );

  // FRAMING OF THE CODEWORD BEING RECEIVED
  // Tracker pulses count only between the start and the last pair, so that a
  // late pulse never lands on the next codeword.
  logic receiving;
  logic done_r;
  logic bad_r;
  logic [SEQ_W-1:0] seq_r;
  info_t syn_info_r;
  info_t solve_info_r;

  assign receiving = |i_start || pair;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      bad_r  <= 1'b0;
      seq_r  <= '0;
    end else if (|i_start) begin
      done_r <= i_done;
      bad_r  <= i_bad;
      seq_r  <= i_seq;
    end else if (receiving) begin
      done_r <= done_r || i_done;
      bad_r  <= bad_r || i_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      syn_info_r   <= '0;
      solve_info_r <= '0;
    end else begin
      if (pair_last) begin
        syn_info_r.data_blocks <= data_blocks;
        syn_info_r.frame_ok    <= (done_r || i_done) && !(bad_r || i_bad);
        syn_info_r.seq         <= seq_r;
      end
      if (syn_valid) solve_info_r <= syn_info_r;
    end
  end

  // SOLVER
  logic solved;
  logic [RS_T:0][7:0] lambda;
  logic [RS_T-1:0][7:0] omega;
  logic [5:0] order;

  bat_us_fec_ribm u_ribm (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (syn_valid),
      .i_syn   (syn),
      .o_valid (solved),
      .o_lambda(lambda),
      .o_omega (omega),
      .o_order (order)
  );

  // SEARCH
  logic err_valid;
  logic [3:0] err_group;
  logic [GROUP_SYMS-1:0][7:0] err;
  logic dec_valid;

  bat_us_fec_chien #(
      .INDEX_W(INDEX_W),
      .SEQ_W  (SEQ_W)
  ) u_chien (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (solved),
      .i_lambda     (lambda),
      .i_omega      (omega),
      .i_order      (order),
      .i_data_blocks(solve_info_r.data_blocks),
      .i_frame_ok   (solve_info_r.frame_ok),
      .i_seq        (solve_info_r.seq),
      .o_err_valid  (err_valid),
      .o_err_group  (err_group),
      .o_err        (err),
      .o_dec_valid  (dec_valid),
      .o_pass       (o_pass),
      .o_symbols    (o_symbols),
      .o_seq        (o_seq)
  );

  // CORRECTION STORE
  // Error values of the data symbols, in transmission order. A group is
  // rewritten by the next codeword only after the last block that reads it
  // has left, given REUSE_CYCLES.
  logic [MASK_SYMS-1:0][7:0] mask_r;
  logic [MASK_W-1:0] mask_bits;

  always_ff @(posedge i_clk) begin
    for (int u = 0; u < MASK_SYMS; u++) begin
      if (err_valid && err_group == 4'(u / GROUP_SYMS)) mask_r[u] <= err[u%GROUP_SYMS];
    end
  end

  assign mask_bits = mask_r;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      o_rd_mask[s] = '0;
      for (int b = 0; b < CW_DATA; b++) begin
        if (i_rd_index[s] == INDEX_W'(b)) o_rd_mask[s] = mask_bits[FEC_BLK_W*b+:FEC_BLK_W];
      end
    end
  end

  // VERDICT HELD
  logic dec_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dec_held_r <= 1'b0;
    else if (dec_valid) dec_held_r <= 1'b1;
  end

  assign o_dec_held = dec_held_r || dec_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [$clog2(REUSE_CYCLES+1)-1:0] since_first_r;
  logic [DECIDE_CYCLES-1:0] first_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_first_r <= ($bits(since_first_r))'(REUSE_CYCLES);
      first_pipe_r  <= '0;
    end else begin
      first_pipe_r <= {first_pipe_r[DECIDE_CYCLES-2:0], pair_first};
      if (pair_first) since_first_r <= ($bits(since_first_r))'(1);
      else if (since_first_r != ($bits(since_first_r))'(REUSE_CYCLES))
        since_first_r <= since_first_r + 1'b1;
    end
  end

  a_lane_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_first |-> since_first_r == ($bits(
      since_first_r
  ))'(REUSE_CYCLES))
  else $error("bat_us_fec_lane: codeword starts while the lane is busy with the previous one");

  a_verdict_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_valid == first_pipe_r[DECIDE_CYCLES-1])
  else $error("bat_us_fec_lane: verdict off the fixed schedule");

  a_framing_in_reception :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done || i_bad |-> receiving)
  else $error("bat_us_fec_lane: framing pulse outside the codeword's reception");
`endif

endmodule
