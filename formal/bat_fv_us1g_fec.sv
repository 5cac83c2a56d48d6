// Proof harness of the 1G frame buffer at small sizes, plain frames from a PCS that keeps its contract.
module bat_fv_us1g_fec
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input us1g_byte_t [1:0] i_byte,
    input us1g_ctx_t        i_ctx
);

  localparam int BUF_WORDS = 4;
  localparam int FRAME_QUEUE = 2;
  localparam int INDEX_W = 3;
  localparam int OFFSET_W = 5;

  us1g_fec_byte_t [1:0] out_byte;
  us1g_ctx_t out_ctx;
  us1g_drop_t code_drop;
  us1g_fec_evt_t evt;
  logic [3:0] sym1g;

  bat_us1g_fec #(
      .BUF_WORDS  (BUF_WORDS),
      .FRAME_QUEUE(FRAME_QUEUE)
  ) u_fec (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_byte     (i_byte),
      .i_ctx      (i_ctx),
      .o_byte     (out_byte),
      .o_ctx      (out_ctx),
      .o_code_drop(code_drop),
      .o_evt      (evt),
      .o_sym1g    (sym1g)
  );

  // The watched frame and byte are any values, held from the start. Flops
  // without an initial value start free in the proof.
  logic [ INDEX_W-1:0] watch;
  logic [OFFSET_W-1:0] watch_byte;

  always_ff @(posedge i_clk) begin
    watch <= watch;
    watch_byte <= watch_byte;
  end

  bat_fv_us1g_fec_chk #(
      .INDEX_W (INDEX_W),
      .OFFSET_W(OFFSET_W)
  ) u_chk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_byte      (i_byte),
      .i_ctx       (i_ctx),
      .o_byte      (out_byte),
      .o_ctx       (out_ctx),
      .o_evt       (evt),
      .i_watch     (watch),
      .i_watch_byte(watch_byte),
      .i_plain_only(1'b1)
  );

  // PCS CONTRACT
  // Frames are plain and run from first to last. Slots are packed, first is
  // in slot 0, a cycle holds one frame, and a frame that ends good is
  // followed by at least one cycle without bytes.
  logic init_r = 1'b1;
  logic open_r;
  logic good_end_r;
  logic [1:0] ends;
  logic opening;

  always_comb begin
    opening = i_byte[0].valid && i_byte[0].first;
    for (int s = 0; s < 2; s++) ends[s] = i_byte[s].valid && i_byte[s].last;
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      open_r <= 1'b0;
      good_end_r <= 1'b0;
    end else begin
      if (opening) open_r <= 1'b1;
      if (ends != '0) open_r <= 1'b0;
      good_end_r <= ends[0] ? !i_byte[0].bad : ends[1] && !i_byte[1].bad;
    end
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_byte[1].valid || i_byte[0].valid);
      assume (!(i_byte[1].valid && i_byte[1].first));
      assume (!(ends[0] && i_byte[1].valid));
      assume (!i_byte[0].valid || open_r || opening);
      assume (!(open_r && opening));
      assume (!(good_end_r && i_byte[0].valid));
      assume (!opening || !i_ctx.fec);
      for (int s = 0; s < 2; s++) begin
        assume (!i_byte[s].valid || !i_byte[s].parity);
        assume (!i_byte[s].valid || i_byte[s].data_last == (i_byte[s].last && !i_byte[s].bad));
      end
    end
  end

  // REACH
  // More bytes out than the buffer holds means its pointers have wrapped
  logic [4:0] bytes_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bytes_out_r <= '0;
    else if (bytes_out_r < 5'd31)
      bytes_out_r <= bytes_out_r + 5'(out_byte[0].valid) + 5'(out_byte[1].valid);
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_rolled_back : cover (code_drop.valid);
      c_wrapped : cover (bytes_out_r > 5'(2 * BUF_WORDS));
    end
  end

endmodule
