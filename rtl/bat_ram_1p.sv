// Single-port RAM wrapper, flops or SG13G2 SRAM macros.
module bat_ram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AW = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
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
  // Single-port macros with mask and BIST pins: 64x64, 256 deep at 16, 32,
  // 48 or 64 bits, 512 and 1024 deep at 16, 32 or 64 bits, 2048x64. Deeper
  // arrays stack rows of 2048.
  function automatic int macro_depth(int depth);
    if (depth <= 64) return 64;
    if (depth <= 256) return 256;
    if (depth <= 512) return 512;
    if (depth <= 1024) return 1024;
    return 2048;
  endfunction

  function automatic int macros_for(int width, int macro_w);
    return (width + macro_w - 1) / macro_w;
  endfunction

  // Fewest macros first, then the narrowest macro that reaches that count
  function automatic int macro_width(int depth, int width);
    int best;
    if (depth == 64 || depth == 2048) return 64;
    best = 64;
    if (depth == 256 && macros_for(width, 48) <= macros_for(width, best)) best = 48;
    if (macros_for(width, 32) <= macros_for(width, best)) best = 32;
    if (macros_for(width, 16) <= macros_for(width, best)) best = 16;
    return best;
  endfunction


  if (USE_MACRO) begin : g_macro
`ifdef SYNTHESIS
    localparam int MACRO_DEPTH = macro_depth(DEPTH);
    localparam int MACRO_WIDTH = macro_width(MACRO_DEPTH, WIDTH);
    localparam int MACRO_AW = $clog2(MACRO_DEPTH);
    localparam int COLS = macros_for(WIDTH, MACRO_WIDTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * MACRO_WIDTH;

    logic [MACRO_AW+ROW_W-1:0] addr_full;
    logic [         ROW_W-1:0] row;
    logic [         ROW_W-1:0] rd_row_r;
    logic [         PAD_W-1:0] wdata_pad;
    logic [         PAD_W-1:0] row_dout  [2**ROW_W];

    assign addr_full = (MACRO_AW + ROW_W)'(i_addr);
    assign row = addr_full[MACRO_AW+:ROW_W];
    assign wdata_pad = PAD_W'(i_wdata);

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) rd_row_r <= row;
    end

    assign o_rdata = row_dout[rd_row_r][WIDTH-1:0];

    // DLY must be tied high. BIST is unused and the masks enable every bit.
    `define BAT_SRAM_1P(NAME) \
    NAME u_sram ( \
        .A_CLK      (i_clk), \
        .A_MEN      (sel), \
        .A_WEN      (i_we), \
        .A_REN      (!i_we), \
        .A_ADDR     (addr_full[MACRO_AW-1:0]), \
        .A_DIN      (col_din), \
        .A_BM       ({MACRO_WIDTH{1'b1}}), \
        .A_DLY      (1'b1), \
        .A_DOUT     (col_dout), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR('0), \
        .A_BIST_DIN ('0), \
        .A_BIST_BM  ('0) \
    )

    for (genvar row_idx = 0; row_idx < ROWS; row_idx++) begin : g_row
      logic sel;

      assign sel = i_en && (row == ROW_W'(row_idx));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] col_din;
        logic [MACRO_WIDTH-1:0] col_dout;

        assign col_din = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_dout[row_idx][col*MACRO_WIDTH+:MACRO_WIDTH] = col_dout;

        if (MACRO_DEPTH == 64) begin : g_64x64
          `BAT_SRAM_1P(RM_IHPSG13_1P_64x64_c2_bm_bist);
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 16) begin : g_256x16
          `BAT_SRAM_1P(RM_IHPSG13_1P_256x16_c2_bm_bist);
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
          `BAT_SRAM_1P(RM_IHPSG13_1P_256x32_c2_bm_bist);
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 48) begin : g_256x48
          `BAT_SRAM_1P(RM_IHPSG13_1P_256x48_c2_bm_bist);
        end else if (MACRO_DEPTH == 256) begin : g_256x64
          `BAT_SRAM_1P(RM_IHPSG13_1P_256x64_c2_bm_bist);
        end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 16) begin : g_512x16
          `BAT_SRAM_1P(RM_IHPSG13_1P_512x16_c2_bm_bist);
        end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 32) begin : g_512x32
          `BAT_SRAM_1P(RM_IHPSG13_1P_512x32_c2_bm_bist);
        end else if (MACRO_DEPTH == 512) begin : g_512x64
          `BAT_SRAM_1P(RM_IHPSG13_1P_512x64_c2_bm_bist);
        end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 16) begin : g_1024x16
          `BAT_SRAM_1P(RM_IHPSG13_1P_1024x16_c2_bm_bist);
        end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 32) begin : g_1024x32
          `BAT_SRAM_1P(RM_IHPSG13_1P_1024x32_c2_bm_bist);
        end else if (MACRO_DEPTH == 1024) begin : g_1024x64
          `BAT_SRAM_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist);
        end else begin : g_2048x64
          `BAT_SRAM_1P(RM_IHPSG13_1P_2048x64_c2_bm_bist);
        end
      end
    end

    // Row select past the last row reads zero
    for (genvar spare = ROWS; spare < 2 ** ROW_W; spare++) begin : g_spare
      assign row_dout[spare] = '0;
    end

    `undef BAT_SRAM_1P
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) mem[i_addr] <= i_wdata;
    end

    // Simulation drives X after a write so that a reader relying on the old
    // value is caught. Synthesis keeps the old value, as the macros do.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) rdata_r <= mem[i_addr];
`ifndef SYNTHESIS
      if (i_en && i_we) rdata_r <= 'x;
`endif
    end

    assign o_rdata = rdata_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH)
  else $error("bat_ram_1p: address past DEPTH");
`endif

endmodule
