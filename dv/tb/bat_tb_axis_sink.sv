// Upstream client: random TREADY, every frame handed to the scoreboard whole.
module bat_tb_axis_sink
  import bat_tb_pkg::*;
  import bat_tb_sb_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  longint       i_cycle,
    input  logic [127:0] i_tdata,
    input  logic [ 15:0] i_tkeep,
    input  logic         i_tlast,
    input  logic [  9:0] i_tuser,
    input  logic         i_tvalid,
    output logic         o_tready
);

  rng_c   rng = new(64'h5EED_0002);  // bat_tb reseeds it at time zero
  int     ready_permille = 1000;
  bit     hold_low;
  int     frames;
  int     errored;  // frames with TUSER error on their last beat
  int     beats;
  bit     in_frame;
  logic [7:0] link;
  int     protocol_errors;

  initial begin
    o_tready = 1'b0;
  end

  function void seed(longint unsigned value);
    rng = new(value);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      // A frame cut by the datapath reset is discarded
      in_frame <= 1'b0;
      bm_dpi_rx_clear();
    end else if (i_tvalid && o_tready) begin
      beats++;
      if (!in_frame) begin
        bm_dpi_rx_clear();
        link <= i_tuser[7:0];
      end else if (i_tuser[7:0] != link) begin
        protocol_errors++;
        $error("upstream link index changed inside a frame");
      end
      if (i_tuser[8]) begin
        protocol_errors++;
        $error("upstream TUSER[8] set");
      end
      if (!i_tlast && i_tuser[9]) begin
        protocol_errors++;
        $error("upstream TUSER error before the last beat");
      end
      if (!bm_dpi_rx_beat(i_tdata, i_tkeep) || (!i_tlast && i_tkeep != 16'hFFFF)) begin
        protocol_errors++;
        $error("upstream TKEEP 0x%04h not contiguous or short before the last beat", i_tkeep);
      end
      in_frame <= !i_tlast;
      if (i_tlast) begin
        frames++;
        if (i_tuser[9]) errored++;
        sb.us_client(in_frame ? int'(link) : int'(i_tuser[7:0]), i_tuser[9], i_cycle);
      end
    end
    o_tready <= !hold_low && rng.chance(ready_permille);
  end

endmodule
