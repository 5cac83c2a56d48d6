// Allocator REPORT table: queue, latest queued bytes and a present flag per LLID.
module bat_dba_rpt
  import bat_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    input logic [LLID_N-1:0] i_llid_registered,

    input  logic       i_rpt_valid,
    input  report_wr_t i_rpt,
    output logic       o_rpt_ready,

    // Pass reads, data one cycle later; a read with i_clear empties the entry
    input  logic         i_rd,
    input  llid_t        i_rd_llid,
    input  logic         i_clear,
    output logic  [31:0] o_rd_bytes,
    output logic         o_rd_present,

    output logic [31:0] o_drop_count
);

  localparam int LEVEL_W = $clog2(DBA_REPORT_FIFO_DEPTH + 1);

  // QUEUE
  logic fifo_ready;
  logic fifo_valid;
  report_wr_t head;
  logic [LEVEL_W-1:0] level;
  logic drain;
  logic write;
  logic drop;

  assign o_rpt_ready = i_rst_n && !i_sweep_busy && fifo_ready;

  bat_fifo #(
      .WIDTH         ($bits(report_wr_t)),
      .DEPTH         (DBA_REPORT_FIFO_DEPTH),
      .OVERFLOW_CHECK(1'b0)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rpt_valid && o_rpt_ready),
      .i_data (i_rpt),
      .o_ready(fifo_ready),
      .o_valid(fifo_valid),
      .o_data (head),
      .i_ready(drain),
      .o_level(level)
  );

  // A REPORT waits one cycle when the pass reads its LLID, because the table
  // cannot be read and written at one address in one cycle.
  assign drain = fifo_valid && !i_sweep_busy && !(i_rd && i_rd_llid == head.llid);
  assign write = drain && i_llid_registered[head.llid];
  assign drop  = drain && !i_llid_registered[head.llid];

  // TABLE
  logic wr_en;
  llid_t wr_addr;
  logic [31:0] wr_data;

  always_comb begin
    wr_en   = i_rst_n && write;
    wr_addr = head.llid;
    wr_data = head.bytes;
    if (i_rst_n && i_sweep_busy) begin
      wr_en   = 1'b1;
      wr_addr = i_sweep_addr;
      wr_data = '0;
    end
  end

  bat_ram_2p #(
      .DEPTH(LLID_N),
      .WIDTH(32)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (i_rst_n && i_rd),
      .i_rd_addr(i_rd_llid),
      .o_rd_data(o_rd_bytes)
  );

  // PRESENT FLAGS
  // An emptied entry reads as zero bytes. The flag stands in for a write of
  // zero, which would take the write port from the queue.
  logic [LLID_N-1:0] present_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= '0;
    end else begin
      if (i_rd && i_clear) present_r[i_rd_llid] <= 1'b0;
      if (write) present_r[head.llid] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd) o_rd_present <= present_r[i_rd_llid];
  end

  // DROP COUNT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drop_count <= '0;
    end else if (drop) begin
      o_drop_count <= o_drop_count + 32'd1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level <= LEVEL_W'(DBA_REPORT_FIFO_DEPTH))
  else $error("bat_dba_rpt: REPORT queue past its depth");

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rpt_valid && o_rpt_ready |-> level < LEVEL_W'(DBA_REPORT_FIFO_DEPTH))
  else $error("bat_dba_rpt: REPORT taken into a full queue");

  a_not_read_while_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && i_rd && head.llid == i_rd_llid))
  else $error("bat_dba_rpt: REPORT written while the pass reads its LLID");
`endif

endmodule
