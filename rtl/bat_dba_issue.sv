// Allocator requests: grant queue, split of long grants and the last registration check.
module bat_dba_issue
  import bat_pkg::*;
  import bat_dba_pkg::*;
#(
    parameter  int DEPTH   = 8,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                     i_grant_valid,
    input  dba_grant_t               i_grant,
    input  logic                     i_grant_rate_1g,
    output logic       [LEVEL_W-1:0] o_level,
    input  logic       [  CAP_W-1:0] i_og,
    input  logic       [  CAP_W-1:0] i_og_1g,

    input logic [LLID_N-1:0] i_llid_registered,

    output logic       o_req_valid,
    output grant_req_t o_req,
    input  logic       i_req_ready,

    output logic o_idle
);

  // QUEUE
  // The rate rides beside the grant, so a 1G grant is split with OG1
  typedef struct packed {
    dba_grant_t grant;
    logic       rate_1g;
  } queued_t;

  queued_t fifo_in;
  queued_t fifo_out;
  logic fifo_valid;
  dba_grant_t head;
  logic head_rate_1g;
  // The excess phase never offers a grant without room for it
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_ready_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pop;

  assign fifo_in.grant = i_grant;
  assign fifo_in.rate_1g = i_grant_rate_1g;
  assign head = fifo_out.grant;
  assign head_rate_1g = fifo_out.rate_1g;

  bat_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_grant_valid),
      .i_data (fifo_in),
      .o_ready(fifo_ready_unused),
      .o_valid(fifo_valid),
      .o_data (fifo_out),
      .i_ready(pop),
      .o_level(o_level)
  );

  // OFFERED GRANT
  // A grant past GRANT_MAX goes out as two requests whose lengths add up to
  // the grant less OG, so the two footprints add up to the grant's own.
  logic out_valid_r;
  llid_t out_llid_r;
  logic out_split_r;
  logic [CAP_W-1:0] out_len_r;
  logic [CAP_W-1:0] out_half_r;
  logic [CAP_W-1:0] head_og;
  logic second_r;
  logic registered;
  logic taken;
  logic finish;

  assign registered = i_llid_registered[out_llid_r];
  assign o_req_valid = i_rst_n && out_valid_r && registered;
  assign taken = o_req_valid && i_req_ready;

  // A request whose LLID is no longer REGISTERED is dropped, the second half
  // of a split grant included.
  assign finish = out_valid_r && (!registered || (taken && (!out_split_r || second_r)));
  assign pop = fifo_valid && (!out_valid_r || finish);

  always_comb begin
    o_req      = '0;
    o_req.disc = 1'b0;
    o_req.llid = out_llid_r;
    o_req.last = !out_split_r || second_r;
    if (!out_split_r) o_req.len = out_len_r[15:0];
    else if (second_r) o_req.len = 16'(out_half_r >> 1);
    else o_req.len = 16'((out_half_r >> 1) + CAP_W'(out_half_r[0]));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      second_r    <= 1'b0;
    end else begin
      if (pop) out_valid_r <= 1'b1;
      else if (finish) out_valid_r <= 1'b0;
      if (finish) second_r <= 1'b0;
      else if (taken) second_r <= 1'b1;
    end
  end

  assign head_og = head_rate_1g ? i_og_1g : i_og;

  always_ff @(posedge i_clk) begin
    if (pop) begin
      out_llid_r  <= head.llid;
      out_split_r <= head.len > CAP_W'(GRANT_MAX);
      out_len_r   <= head.len;
      out_half_r  <= head.len - head_og;
    end
  end

  assign o_idle = !fifo_valid && !out_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CAP_W-1:0] out_og_r;

  always_ff @(posedge i_clk) begin
    if (pop) out_og_r <= head_og;
  end

  a_registered_when_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> i_llid_registered[o_req.llid])
  else $error("bat_dba_issue: request for an LLID that is not REGISTERED");

  a_split_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && out_split_r |-> out_half_r < CAP_W'(2 * GRANT_MAX))
  else $error("bat_dba_issue: split grant does not fit two requests");

  a_nonzero_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> o_req.len != '0)
  else $error("bat_dba_issue: request of zero length");

  a_split_above_og :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && out_split_r |-> out_len_r > out_og_r)
  else $error("bat_dba_issue: split grant shorter than LASER_OFF + GUARD");
`endif

endmodule
