// 1G MAC
module bat_cover_us1g_mac
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input us1g_out_t o_out1g,
    input logic      o_msg1g_valid,
    input mpcp_msg_t o_msg1g,
    input logic      o_us1g_beat_valid,
    input logic      i_us1g_beat_ready
);

  // FRAME OUTCOMES
  c_mac1g_client :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_out1g.valid && o_out1g.reason == OUT1G_CLIENT);

  c_mac1g_mpcp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_out1g.valid && o_out1g.reason == OUT1G_MPCP);

  c_mac1g_crc8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_out1g.valid && o_out1g.reason == OUT1G_CRC8);

  c_mac1g_llid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_out1g.valid && o_out1g.reason == OUT1G_LLID);

  c_mac1g_fcs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_out1g.valid && o_out1g.reason == OUT1G_FCS);

  c_mac1g_mpcp_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_out1g.valid && o_out1g.reason == OUT1G_MPCP_DROP);

  c_mac1g_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_out1g.valid && o_out1g.reason == OUT1G_OVERFLOW);

  c_mac1g_marked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_out1g.valid && o_out1g.marked);

  // MPCP
  c_mac1g_register_req :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msg1g_valid && o_msg1g.kind == MSG_REG_REQ && o_msg1g.disc);

  c_mac1g_fifo_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_us1g_beat_valid && !i_us1g_beat_ready);

endmodule

bind bat_us1g_mac bat_cover_us1g_mac u_cover_us1g_mac (.*);
