// Quarantine FIFO of deregistered LLIDs, with a build pointer for their REGISTERs.
module bat_disc_quar
  import bat_pkg::*;
#(
    parameter int LLIDS  = LLID_N,  // a power of two
    parameter int UNIT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // DEREGISTRATION
    input logic               i_push,
    input llid_t              i_push_llid,
    input logic  [UNIT_W-1:0] i_push_release,

    // DEREGISTER REGISTER BUILD
    output logic  o_build_valid,
    output llid_t o_build_llid,
    input  logic  i_build_done,

    // RELEASE
    output logic               o_head_valid,
    output llid_t              o_head_llid,
    output logic  [UNIT_W-1:0] o_head_release,
    input  logic               i_pop
);

  localparam int PTR_W = $clog2(LLIDS);
  localparam int COUNT_W = $clog2(LLIDS + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(LLIDS);

  llid_t               llid_mem                                                   [LLIDS];
  logic  [ UNIT_W-1:0] release_mem                                                [LLIDS];
  logic  [  PTR_W-1:0] wr_ptr_r;
  logic  [  PTR_W-1:0] build_ptr_r;
  logic  [  PTR_W-1:0] rd_ptr_r;
  logic  [COUNT_W-1:0] count_r;  // entries held
  logic  [COUNT_W-1:0] built_r;  // entries from the head whose REGISTER is queued

  assign o_build_valid = built_r != count_r;
  assign o_build_llid = llid_mem[build_ptr_r];
  assign o_head_valid = built_r != '0;
  assign o_head_llid = llid_mem[rd_ptr_r];
  assign o_head_release = release_mem[rd_ptr_r];

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      llid_mem[wr_ptr_r]    <= i_push_llid;
      release_mem[wr_ptr_r] <= i_push_release;
    end
  end

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      build_ptr_r <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      built_r     <= '0;
    end else begin
      if (i_push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (i_build_done) build_ptr_r <= build_ptr_r + 1'b1;
      if (i_pop) rd_ptr_r <= rd_ptr_r + 1'b1;

      if (i_push && !i_pop) count_r <= count_r + 1'b1;
      else if (i_pop && !i_push) count_r <= count_r - 1'b1;

      if (i_build_done && !i_pop) built_r <= built_r + 1'b1;
      else if (i_pop && !i_build_done) built_r <= built_r - 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r != FULL)
  else $error("bat_disc_quar: push into a full quarantine FIFO");

  a_pop_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid)
  else $error("bat_disc_quar: release of an entry whose REGISTER is not queued");

  a_build_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_build_done |-> o_build_valid)
  else $error("bat_disc_quar: build past the last entry");

  a_built_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) built_r <= count_r && count_r <= FULL)
  else $error("bat_disc_quar: pointers out of order");

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_ptr_r + PTR_W'(built_r) == build_ptr_r
      && rd_ptr_r + PTR_W'(count_r) == wr_ptr_r)
  else $error("bat_disc_quar: pointers disagree with the counts");
`endif

endmodule
