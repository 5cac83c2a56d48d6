// Host window responder standing in for a unit that owns per-LLID tables.
module tb_host_unit
  import bat_pkg::*;
#(
    parameter bit GRANT_UNIT = 1'b0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  int               i_latency,   // cycles from request to answer, 1 to 4
    input  logic             i_valid,
    input  host_req_t        i_req,
    output logic             o_ack,
    output logic      [31:0] o_rdata,
    output int               o_requests,
    output int               o_faults
);

  bit pending;
  int count;
  host_req_t snap;

  function automatic logic [31:0] table_value(input host_req_t r);
    if (GRANT_UNIT) return (r.sel == 2'd0) ? {16'd0, 8'hA5, r.llid} : '0;
    return {6'h2B, r.sel, r.llid, ~r.llid, 6'h15, r.sel};
  endfunction

  always @(posedge i_clk) begin
    o_ack <= 1'b0;
    if (!i_rst_n) begin
      pending = 1'b0;
    end else begin
      if (pending) begin
        if (!i_valid || i_req != snap) begin
          o_faults <= o_faults + 1;
          $display("ERROR tb_host_unit: request dropped or changed before its answer");
        end
      end else if (i_valid && !o_ack) begin
        if (i_req.write) begin
          o_faults <= o_faults + 1;
          $display("ERROR tb_host_unit: write on a read-only host window");
        end
        snap = i_req;
        count = i_latency - 1;
        pending = 1'b1;
        o_requests <= o_requests + 1;
      end
      if (pending) begin
        if (count == 0) begin
          o_ack   <= 1'b1;
          o_rdata <= table_value(snap);
          pending = 1'b0;
        end else begin
          count--;
        end
      end
    end
  end

  initial begin
    o_requests = 0;
    o_faults   = 0;
  end

endmodule
