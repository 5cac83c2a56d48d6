// One-write one-read RAM wrapper, flops or SG13G2 SRAM macros.
module bat_ram_2p #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int AW = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_wr_en,
    input  logic [   AW-1:0] i_wr_addr,
    input  logic [WIDTH-1:0] i_wr_data,
    input  logic             i_rd_en,
    input  logic [   AW-1:0] i_rd_addr,
    output logic [WIDTH-1:0] o_rd_data
);

  // Arrays up to this size stay in flops even in synthesis
  localparam int FLOP_BITS_MAX = 4096;

`ifdef SYNTHESIS
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS_ON && DEPTH * WIDTH > FLOP_BITS_MAX;

  // MACRO SELECTION
  // Two-port macros come 64 deep (22 or 32 bits, no mask or BIST pins) and
  // 256 to 1024 deep (16 or 32 bits). Deeper arrays stack rows of 1024.
  function automatic int macro_depth(int depth);
    if (depth <= 64) return 64;
    if (depth <= 256) return 256;
    if (depth <= 512) return 512;
    return 1024;
  endfunction

  // Fewest macros first, then the narrowest macro that reaches that count
  function automatic int macro_width(int depth, int width);
    int narrow;
    int wide;
    narrow = (depth == 64) ? 22 : 16;
    wide   = 32;
    if ((width + narrow - 1) / narrow <= (width + wide - 1) / wide) return narrow;
    return wide;
  endfunction


  if (USE_MACRO) begin : g_macro
`ifdef SYNTHESIS
    localparam int MACRO_DEPTH = macro_depth(DEPTH);
    localparam int MACRO_WIDTH = macro_width(MACRO_DEPTH, WIDTH);
    localparam int MACRO_AW = $clog2(MACRO_DEPTH);
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * MACRO_WIDTH;

    logic [MACRO_AW+ROW_W-1:0] wr_addr_full;
    logic [MACRO_AW+ROW_W-1:0] rd_addr_full;
    logic [         ROW_W-1:0] wr_row;
    logic [         ROW_W-1:0] rd_row;
    logic [         ROW_W-1:0] rd_row_r;
    logic [         PAD_W-1:0] wr_data_pad;
    logic [         PAD_W-1:0] row_dout     [2**ROW_W];

    assign wr_addr_full = (MACRO_AW + ROW_W)'(i_wr_addr);
    assign rd_addr_full = (MACRO_AW + ROW_W)'(i_rd_addr);
    assign wr_row = wr_addr_full[MACRO_AW+:ROW_W];
    assign rd_row = rd_addr_full[MACRO_AW+:ROW_W];
    assign wr_data_pad = PAD_W'(i_wr_data);

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_row_r <= rd_row;
    end

    assign o_rd_data = row_dout[rd_row_r][WIDTH-1:0];

    // Port A writes and port B reads. DLY must be tied high, and BIST and
    // bit masks are unused, so the masks enable every bit.
    `define BAT_SRAM_2P_BIST(NAME) \
    NAME u_sram ( \
        .A_CLK      (i_clk), \
        .A_MEN      (wr_sel), \
        .A_WEN      (1'b1), \
        .A_REN      (1'b0), \
        .A_ADDR     (wr_addr_full[MACRO_AW-1:0]), \
        .A_DIN      (col_din), \
        .A_BM       ({MACRO_WIDTH{1'b1}}), \
        .A_DLY      (1'b1), \
        .A_DOUT     (), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR('0), \
        .A_BIST_DIN ('0), \
        .A_BIST_BM  ('0), \
        .B_CLK      (i_clk), \
        .B_MEN      (rd_sel), \
        .B_WEN      (1'b0), \
        .B_REN      (1'b1), \
        .B_ADDR     (rd_addr_full[MACRO_AW-1:0]), \
        .B_DIN      ('0), \
        .B_BM       ('0), \
        .B_DLY      (1'b1), \
        .B_DOUT     (col_dout), \
        .B_BIST_CLK (1'b0), \
        .B_BIST_EN  (1'b0), \
        .B_BIST_MEN (1'b0), \
        .B_BIST_WEN (1'b0), \
        .B_BIST_REN (1'b0), \
        .B_BIST_ADDR('0), \
        .B_BIST_DIN ('0), \
        .B_BIST_BM  ('0) \
    )

    `define BAT_SRAM_2P_PLAIN(NAME) \
    NAME u_sram ( \
        .A_CLK (i_clk), \
        .A_MEN (wr_sel), \
        .A_WEN (1'b1), \
        .A_REN (1'b0), \
        .A_ADDR(wr_addr_full[MACRO_AW-1:0]), \
        .A_DIN (col_din), \
        .A_DLY (1'b1), \
        .A_DOUT(), \
        .B_CLK (i_clk), \
        .B_MEN (rd_sel), \
        .B_WEN (1'b0), \
        .B_REN (1'b1), \
        .B_ADDR(rd_addr_full[MACRO_AW-1:0]), \
        .B_DIN ('0), \
        .B_DLY (1'b1), \
        .B_DOUT(col_dout) \
    )

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic wr_sel;
      logic rd_sel;

      assign wr_sel = i_wr_en && (wr_row == ROW_W'(row));
      assign rd_sel = i_rd_en && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] col_din;
        logic [MACRO_WIDTH-1:0] col_dout;

        assign col_din = wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_dout[row][col*MACRO_WIDTH+:MACRO_WIDTH] = col_dout;

        if (MACRO_DEPTH == 64 && MACRO_WIDTH == 22) begin : g_64x22
          `BAT_SRAM_2P_PLAIN(RM_IHPSG13_2P_64x22_c2);
        end else if (MACRO_DEPTH == 64) begin : g_64x32
          `BAT_SRAM_2P_PLAIN(RM_IHPSG13_2P_64x32_c2);
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 16) begin : g_256x16
          `BAT_SRAM_2P_BIST(RM_IHPSG13_2P_256x16_c2_bm_bist);
        end else if (MACRO_DEPTH == 256) begin : g_256x32
          `BAT_SRAM_2P_BIST(RM_IHPSG13_2P_256x32_c2_bm_bist);
        end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 16) begin : g_512x16
          `BAT_SRAM_2P_BIST(RM_IHPSG13_2P_512x16_c2_bm_bist);
        end else if (MACRO_DEPTH == 512) begin : g_512x32
          `BAT_SRAM_2P_BIST(RM_IHPSG13_2P_512x32_c2_bm_bist);
        end else if (MACRO_WIDTH == 16) begin : g_1024x16
          `BAT_SRAM_2P_BIST(RM_IHPSG13_2P_1024x16_c2_bm_bist);
        end else begin : g_1024x32
          `BAT_SRAM_2P_BIST(RM_IHPSG13_2P_1024x32_c2_bm_bist);
        end
      end
    end

    // Row select past the last row reads zero
    for (genvar spare = ROWS; spare < 2 ** ROW_W; spare++) begin : g_spare
      assign row_dout[spare] = '0;
    end

    `undef BAT_SRAM_2P_BIST
    `undef BAT_SRAM_2P_PLAIN
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] mem       [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_data_r <= mem[i_rd_addr];
    end

    assign o_rd_data = rd_data_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_wr_collide :
  assert property (@(posedge i_clk) !(i_wr_en && i_rd_en && i_wr_addr == i_rd_addr))
  else $error("bat_ram_2p: read and write of one address in one cycle");

  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> 32'(i_wr_addr) < DEPTH)
  else $error("bat_ram_2p: write address past DEPTH");

  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> 32'(i_rd_addr) < DEPTH)
  else $error("bat_ram_2p: read address past DEPTH");
`endif

endmodule
