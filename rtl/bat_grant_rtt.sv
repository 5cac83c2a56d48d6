// Per-LLID RTT table of the grant unit, with its placement and host ports.
module bat_grant_rtt
  import bat_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    // Writes from discovery, taken every cycle they come
    input logic    i_wr_valid,
    input rtt_wr_t i_wr,

    // Placement read, data one cycle after a granted request
    output logic         o_rd_free,
    input  logic         i_rd_en,
    input  llid_t        i_rd_llid,
    output logic  [15:0] o_rd_rtt,

    // Host window
    input  logic             i_hwin_valid,
    // The RTT table is read-only to the host, so write data is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_req_t        i_hwin,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             o_hwin_ack,
    output logic      [31:0] o_hwin_rdata
);

  localparam int RTT_W = 16;

  logic ram_en;
  logic ram_we;
  llid_t ram_addr;
  logic [RTT_W-1:0] ram_wdata;
  logic [RTT_W-1:0] ram_rdata;
  logic host_issue;
  logic host_rd_r;
  logic host_ack_r;
  logic [31:0] host_rdata_r;

  // PORT ARBITRATION
  // Sweep, then discovery writes, then the host, then placement. A host read
  // waits only for a write, so it is answered within three cycles.
  assign host_issue = i_rst_n && i_hwin_valid && !host_rd_r && !host_ack_r && !i_sweep_busy
      && !i_wr_valid;
  assign o_rd_free = i_rst_n && !i_sweep_busy && !i_wr_valid && !host_issue;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = i_rd_llid;
    ram_wdata = '0;
    if (!i_rst_n) begin
      ram_en = 1'b0;
    end else if (i_sweep_busy) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = i_sweep_addr;
    end else if (i_wr_valid) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = i_wr.llid;
      ram_wdata = i_wr.rtt;
    end else if (host_issue) begin
      ram_en   = 1'b1;
      ram_addr = i_hwin.llid;
    end else if (i_rd_en) begin
      ram_en = 1'b1;
    end
  end

  bat_ram_1p #(
      .DEPTH(LLID_N),
      .WIDTH(RTT_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  assign o_rd_rtt = ram_rdata;

  // HOST WINDOW
  // Only sel 0 (RTT) exists here. Other selects read zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_rd_r    <= 1'b0;
      host_ack_r   <= 1'b0;
      host_rdata_r <= '0;
    end else begin
      host_rd_r  <= host_issue;
      host_ack_r <= host_rd_r;
      if (host_rd_r) host_rdata_r <= (i_hwin.sel == 2'd0) ? 32'(ram_rdata) : '0;
    end
  end

  assign o_hwin_ack   = host_ack_r;
  assign o_hwin_rdata = host_rdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  a_rd_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> o_rd_free)
  else $error("bat_grant_rtt: placement read without the port");

  a_host_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_rd_r |-> i_hwin_valid)
  else $error("bat_grant_rtt: host request dropped before its answer");

  a_no_host_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_issue |-> !i_hwin.write)
  else $error("bat_grant_rtt: host write to the read-only RTT table");
`endif  // FORMAL
`endif

endmodule
