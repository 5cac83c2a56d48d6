// 1G DECODER
module bat_cover_us1g_fec
  import bat_pkg::*;
  import bat_us1g_pkg::*;
  import bat_us1g_fec_pkg::*;
#(
    parameter int PTR_W = 12
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input us1g_byte_t     [      1:0] i_byte,
    input us1g_ctx_t                  i_ctx,
    input us1g_fec_byte_t [      1:0] o_byte,
    input us1g_fec_evt_t              o_evt,
    // The buffer level is not visible at the ports
    input logic           [PTR_W-1:0] write_r,
    input logic           [PTR_W-1:0] read_ptr_r
);

  // A 2,000-byte frame held whole. The budget (bat_us1g_fec, Budgets) puts
  // the most at 2,044 bytes and 32 of padding.
  localparam int HIGH_WATER_WORDS = 1000;

  logic [PTR_W-1:0] level;
  assign level = write_r - read_ptr_r;

  logic first_fec;
  logic first_plain;
  assign first_fec   = i_byte[0].valid && i_byte[0].first && i_ctx.fec;
  assign first_plain = i_byte[0].valid && i_byte[0].first && !i_ctx.fec;

  // FRAMES
  c_fec1g_frame_fec :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first_fec);

  c_fec1g_frame_plain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first_plain);

  c_fec1g_frame_marked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_byte[0].valid && o_byte[0].last && o_byte[0].bad) || (o_byte[1].valid && o_byte[1].last && o_byte[1].bad));

  // CODEWORDS
  c_fec1g_cw_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_FEC1G_CW_CORR]);

  c_fec1g_cw_failed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt[EV_FEC1G_CW_FAIL]);

  // FRAME BUFFER
  c_fec1g_buf_high_water :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) 32'(level) >= HIGH_WATER_WORDS);

endmodule

bind bat_us1g_fec bat_cover_us1g_fec #(.PTR_W(PTR_W)) u_cover_us1g_fec (.*);
