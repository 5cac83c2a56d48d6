// Re-encoder of the 1G FEC frames: block remainders, check bytes and their runs to the decoder core.
module bat_us1g_fec_enc
  import bat_pkg::*;
  import bat_us1g_pkg::*;
  import bat_us1g_fec_pkg::*;
#(
    parameter int ALIGN_DEPTH = 6
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  us1g_byte_t [                1:0] i_byte,
    input  logic                             i_fec,      // with first
    output logic       [US1G_FRAME_NO_W-1:0] o_frame_no, // of the FEC frame on i_byte

    output logic [           1:0]      o_valid,
    output logic [           1:0][7:0] o_data,
    output logic                       o_start,
    output logic                       o_last,
    output logic [US1G_LEN_W-1:0]      o_length,
    output logic [US1G_TAG_W-1:0]      o_tag,
    output logic                       o_abort
);

  localparam logic [US1G_RS_PAR-1:0][7:0] GENERATOR = generator_table();
  localparam int BLOCK_INDEX_W = US1G_BLOCK_W;  // indexes up to US1G_BLOCKS_MAX
  localparam int PARITY_INDEX_W = $clog2(US1G_RS_PAR);
  localparam int LEVEL_W = $clog2(ALIGN_DEPTH + 1);

  typedef logic [US1G_RS_PAR-1:0][7:0] remainder_t;  // [i] the coefficient of x^i

  // One step of the systematic encoder
  function automatic remainder_t encode_step(input remainder_t remainder, input logic [7:0] data);
    remainder_t next;
    logic [7:0] feedback;
    feedback = data ^ remainder[US1G_RS_PAR-1];
    next[0]  = gf_mul(feedback, GENERATOR[0]);
    for (int i = 1; i < US1G_RS_PAR; i++) next[i] = remainder[i-1] ^ gf_mul(feedback, GENERATOR[i]);
    return next;
  endfunction

  // FRAME STATE
  logic frame_fec_r;
  logic data_done_r;  // data_last has passed
  logic [US1G_FRAME_NO_W-1:0] frame_no_r;
  logic opening;
  logic fec_now;
  logic [1:0] data_in;
  logic [1:0] parity_in;

  assign opening = i_byte[0].valid && i_byte[0].first;
  assign fec_now = opening ? i_fec : frame_fec_r;
  assign o_frame_no = opening && i_fec ? frame_no_r + 1'b1 : frame_no_r;

  always_comb begin
    data_in[0] = i_byte[0].valid && fec_now && !i_byte[0].parity && (opening || !data_done_r);
    data_in[1] = i_byte[1].valid && fec_now && !i_byte[1].parity
        && !(i_byte[0].valid && i_byte[0].data_last) && (opening || !data_done_r);
  end

  // BLOCK REMAINDERS
  // A block boundary can fall between the two bytes of a cycle, and the
  // second byte then starts its remainder from zero.
  remainder_t working_r;
  remainder_t [US1G_BLOCKS_MAX-1:0] stored_r;
  logic [US1G_LEN_W-1:0] offset_r;  // bytes of the open block
  logic [BLOCK_INDEX_W-1:0] block_r;  // index of the open block
  logic [US1G_LEN_W-1:0] last_length_r;  // k of the last block
  logic [BLOCK_INDEX_W-1:0] blocks_r;  // n
  logic decode_r;  // m of 71 or more

  remainder_t [1:0] step_in;
  remainder_t [1:0] step_out;
  logic [1:0][US1G_LEN_W-1:0] offset_after;
  logic [1:0][BLOCK_INDEX_W-1:0] block_at;
  logic [1:0] closing;
  logic [1:0] ends_data;

  always_comb begin
    for (int s = 0; s < 2; s++) ends_data[s] = data_in[s] && i_byte[s].data_last;

    block_at[0] = opening ? '0 : block_r;
    step_in[0] = opening || offset_r == '0 ? '0 : working_r;
    step_out[0] = encode_step(step_in[0], i_byte[0].data);
    offset_after[0] = (opening ? '0 : offset_r) + US1G_LEN_W'(data_in[0]);
    closing[0] = data_in[0] && (offset_after[0] == US1G_LEN_W'(US1G_RS_K) || ends_data[0]);

    block_at[1] = block_at[0] + BLOCK_INDEX_W'(closing[0]);
    step_in[1] = closing[0] || offset_after[0] == '0 ? '0 : data_in[0] ? step_out[0] : step_in[0];
    step_out[1] = encode_step(step_in[1], i_byte[1].data);
    offset_after[1] = (closing[0] ? '0 : offset_after[0]) + US1G_LEN_W'(data_in[1]);
    closing[1] = data_in[1] && (offset_after[1] == US1G_LEN_W'(US1G_RS_K) || ends_data[1]);
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      if (closing[s] && 32'(block_at[s]) < US1G_BLOCKS_MAX) stored_r[block_at[s]] <= step_out[s];
    end
    if (data_in[1]) working_r <= step_out[1];
    else if (data_in[0]) working_r <= step_out[0];
    for (int s = 0; s < 2; s++) begin
      if (ends_data[s]) begin
        last_length_r <= offset_after[s];
        blocks_r <= block_at[s] + 1'b1;
      end
    end
  end

  // PARITY AND CHECK BYTES
  // Check byte q of a block is its parity byte q XORed with the remainder
  // term of x^(15 - q).
  logic [PARITY_INDEX_W-1:0] parity_r;  // parity bytes of the open run
  logic [BLOCK_INDEX_W-1:0] parity_block_r;
  logic [1:0][PARITY_INDEX_W-1:0] parity_at;
  logic [1:0][BLOCK_INDEX_W-1:0] parity_block_at;
  logic [1:0][7:0] check;
  logic [1:0][US1G_LEN_W-1:0] length_at;
  logic [PARITY_INDEX_W-1:0] parity_after;
  logic [BLOCK_INDEX_W-1:0] parity_block_after;
  logic frame_end;
  logic abort_now;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      parity_in[s] = i_byte[s].valid && !opening && frame_fec_r && data_done_r && decode_r && i_byte[s].parity
          && parity_block_r < blocks_r;
    end
    parity_in[1] = parity_in[1] && !(parity_in[0] && parity_r == '1 && parity_block_r + 1'b1 == blocks_r);

    parity_at[0] = parity_r;
    parity_block_at[0] = parity_block_r;
    parity_at[1] = parity_r + PARITY_INDEX_W'(parity_in[0]);
    parity_block_at[1] = parity_block_r + BLOCK_INDEX_W'(parity_in[0] && parity_r == '1);
    parity_after = parity_at[1] + PARITY_INDEX_W'(parity_in[1]);
    parity_block_after = parity_block_at[1] + BLOCK_INDEX_W'(parity_in[1] && parity_at[1] == '1);

    // Indexes past the last entry come only with parity_in low, and read entry 0
    for (int s = 0; s < 2; s++) begin
      check[s] = i_byte[s].data ^ stored_r[32'(parity_block_at[s]) < US1G_BLOCKS_MAX ? parity_block_at[s] : '0]
          [US1G_RS_PAR-1-int'(parity_at[s])];
      length_at[s] = parity_block_at[s] + 1'b1 == blocks_r ? last_length_r : US1G_LEN_W'(US1G_RS_K);
    end

    // A frame that ends inside a run leaves its block incomplete
    frame_end = (i_byte[0].valid && i_byte[0].last) || (i_byte[1].valid && i_byte[1].last);
    abort_now = frame_end && !opening && parity_after != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_fec_r <= 1'b0;
      data_done_r <= 1'b0;
      frame_no_r <= '0;
      offset_r <= '0;
      block_r <= '0;
      decode_r <= 1'b0;
      parity_r <= '0;
      parity_block_r <= '0;
    end else begin
      if (opening) begin
        frame_fec_r <= i_fec;
        frame_no_r  <= o_frame_no;
      end
      if (opening || data_in != '0) begin
        offset_r <= closing[1] || (closing[0] && !data_in[1]) ? '0 : offset_after[1];
        block_r  <= block_at[1] + BLOCK_INDEX_W'(closing[1]);
      end
      if (ends_data != '0) begin
        data_done_r <= 1'b1;
        decode_r <= block_at[0] != '0 || ends_data[1] && block_at[1] != '0
            || (ends_data[0] ? offset_after[0] : offset_after[1]) >= US1G_LEN_W'(US1G_DECODE_MIN);
      end else if (opening) begin
        data_done_r <= 1'b0;
      end
      if (opening || frame_end) begin
        parity_r <= '0;
        parity_block_r <= '0;
      end else begin
        parity_r <= parity_after;
        parity_block_r <= parity_block_after;
      end
    end
  end

  // REALIGNMENT
  // Check bytes wait here so that every run starts in slot 0 and no cycle
  // holds bytes of two runs. An abort waits behind the bytes before it.
  typedef struct packed {
    logic                  aborted;
    logic [7:0]            data;
    logic                  start;
    logic                  last;
    logic [US1G_LEN_W-1:0] length;
    logic [US1G_TAG_W-1:0] tag;
  } align_t;

  align_t [ALIGN_DEPTH-1:0] align_r;
  logic [LEVEL_W-1:0] level_r;
  align_t [2:0] incoming;
  logic [1:0] push_count;
  logic [1:0] pushes;
  logic [1:0] pops;
  logic pair;

  always_comb begin
    incoming   = '0;
    push_count = '0;
    for (int s = 0; s < 2; s++) begin
      if (parity_in[s]) begin
        incoming[push_count].data = check[s];
        incoming[push_count].start = parity_at[s] == '0;
        incoming[push_count].last = parity_at[s] == '1;
        incoming[push_count].length = length_at[s];
        incoming[push_count].tag = {frame_no_r, parity_block_at[s]};
        push_count = push_count + 1'b1;
      end
    end
    pushes = push_count + 2'(abort_now);
    if (abort_now) incoming[push_count].aborted = 1'b1;
  end

  // Output of this cycle
  assign pair = level_r >= LEVEL_W'(2) && !align_r[0].aborted && !align_r[0].last && !align_r[1].aborted;

  always_comb begin
    o_valid = '0;
    o_abort = 1'b0;
    pops = '0;
    if (level_r != '0) begin
      if (align_r[0].aborted) begin
        o_abort = 1'b1;
        pops = 2'd1;
      end else begin
        o_valid = {pair, 1'b1};
        pops = pair ? 2'd2 : 2'd1;
      end
    end
    o_data[0] = align_r[0].data;
    o_data[1] = align_r[1].data;
    o_start = o_valid[0] && align_r[0].start;
    o_last = pair ? align_r[1].last : o_valid[0] && align_r[0].last;
    o_length = align_r[0].length;
    o_tag = align_r[0].tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
    end else begin
      level_r <= level_r - LEVEL_W'(pops) + LEVEL_W'(pushes);
    end
  end

  // Empty entries past the end keep the shift inside the array
  align_t [ALIGN_DEPTH+2:0] align_padded;

  assign align_padded = {align_t'('0), align_t'('0), align_t'('0), align_r};

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ALIGN_DEPTH; e++) begin
      if (e + 32'(pops) < 32'(level_r)) align_r[e] <= align_padded[e+32'(pops)];
      for (int n = 0; n < 3; n++) begin
        if (n < 32'(pushes) && e == 32'(level_r) - 32'(pops) + n) align_r[e] <= incoming[n];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_align_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n |-> 32'(level_r) - 32'(pops) + 32'(pushes) <= ALIGN_DEPTH)
  else $error("bat_us1g_fec_enc: realignment overflows");

  a_blocks_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (closing[0] || closing[1]) |-> 32'(block_at[closing[0] ? 0 : 1]) < US1G_BLOCKS_MAX)
  else $error("bat_us1g_fec_enc: frame of more than %0d blocks", US1G_BLOCKS_MAX);

  a_parity_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_byte[0].valid && i_byte[0].parity && !opening && frame_fec_r |-> data_done_r)
  else $error("bat_us1g_fec_enc: parity before the end of the data");
`endif

endmodule
