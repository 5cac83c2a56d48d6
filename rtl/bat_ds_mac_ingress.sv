// Downstream client ingress: frame checks at the first beat, size and error rules.
module bat_ds_mac_ingress
  import bat_pkg::*;
  import bat_ds_mac_pkg::*;
#(
    parameter  int FIFO_DEPTH = 8,
    localparam int LEVEL_W    = $clog2(FIFO_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep_busy,

    // AXI4-Stream from the client
    input  logic [     AXIS_W-1:0] i_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_tkeep,
    input  logic                   i_tlast,
    input  logic [AXIS_USER_W-1:0] i_tuser,
    input  logic                   i_tvalid,
    output logic                   o_tready,

    input logic [LLID_N-1:0] i_llid_registered,

    // Beats to the FIFO
    output logic                o_push_valid,
    output beat_t               o_push,
    input  logic  [LEVEL_W-1:0] i_level,

    output evt_vec_t  o_evt,
    output link_evt_t o_link_evt
);

  // Room for one error marker is kept back, because an underrun pushes one
  // without a handshake.
  localparam int READY_LEVEL = FIFO_DEPTH - 2;
  localparam logic [INDEX_W-1:0] OVERSIZE_AT = INDEX_W'(OVERSIZE_INDEX);
  localparam logic [BYTES_W-1:0] OVERSIZE_LAST = BYTES_W'(OVERSIZE_BYTES);

  typedef enum logic [1:0] {
    IN_IDLE = 2'd0,  // between frames
    IN_PASS = 2'd1,  // frame being forwarded
    IN_SKIP = 2'd2   // rest of a frame consumed and discarded
  } in_state_e;

  in_state_e state_r;
  in_state_e state_nxt;
  logic discard_r;
  logic discard_nxt;
  logic [INDEX_W-1:0] count_r;
  logic [INDEX_W-1:0] count_nxt;
  logic tready_r;
  logic push_valid_r;
  logic push_nxt;
  beat_t push_r;
  beat_t entry;
  evt_vec_t evt_r;
  evt_vec_t evt_nxt;
  llid_t frame_link_r;
  logic frame_bcast_r;
  link_evt_t link_evt_r;
  link_evt_t link_evt_nxt;

  logic accept;
  logic [BYTES_W-1:0] bytes;
  llid_t link;
  logic bcast;
  logic user_err;
  logic registered;
  logic oversize;

  // BEAT FIELDS
  always_comb begin
    bytes = BYTES_W'(BEAT_BYTES);
    for (int i = AXIS_KEEP_W - 1; i >= 0; i--) begin
      if (!i_tkeep[i]) bytes = BYTES_W'(i);
    end
  end

  assign accept = i_tvalid && tready_r;
  assign link = i_tuser[TUSER_LINK_LSB+:LLID_W];
  assign bcast = i_tuser[TUSER_BCAST];
  assign user_err = i_tuser[TUSER_ERR];
  assign registered = i_llid_registered[link];
  assign oversize = count_r == OVERSIZE_AT && (!i_tlast || bytes > OVERSIZE_LAST);

  // FRAME RULES
  always_comb begin
    state_nxt = state_r;
    discard_nxt = discard_r;
    count_nxt = count_r;
    push_nxt = 1'b0;
    evt_nxt = '0;

    entry.data = i_tdata;
    entry.bytes = i_tlast ? bytes : BYTES_W'(BEAT_BYTES);
    entry.first = state_r == IN_IDLE;
    entry.last = i_tlast;
    entry.err = 1'b0;
    entry.bcast = bcast;
    entry.link = link;

    case (state_r)
      IN_IDLE: begin
        if (accept) begin
          if (discard_r) begin
            evt_nxt[EV_DS_RESET_DISCARD] = 1'b1;
            discard_nxt = !i_tlast;
            state_nxt = i_tlast ? IN_IDLE : IN_SKIP;
          end else if (!bcast && !registered) begin
            evt_nxt[EV_DS_UNREG_DROP] = 1'b1;
            state_nxt = i_tlast ? IN_IDLE : IN_SKIP;
          end else begin
            push_nxt  = 1'b1;
            count_nxt = INDEX_W'(1);
            if (i_tlast && user_err) begin
              entry.err = 1'b1;
              evt_nxt[EV_DS_CLIENT_ERR] = 1'b1;
            end
            state_nxt = i_tlast ? IN_IDLE : IN_PASS;
          end
        end
      end

      IN_PASS: begin
        if (accept) begin
          push_nxt  = 1'b1;
          count_nxt = count_r + 1'b1;
          if (oversize) begin
            entry.err = 1'b1;
            entry.last = 1'b1;
            evt_nxt[EV_DS_OVERSIZE] = 1'b1;
            state_nxt = i_tlast ? IN_IDLE : IN_SKIP;
          end else begin
            if (i_tlast && user_err) begin
              entry.err = 1'b1;
              evt_nxt[EV_DS_CLIENT_ERR] = 1'b1;
            end
            state_nxt = i_tlast ? IN_IDLE : IN_PASS;
          end
        end else if (!i_tvalid) begin
          // The marker takes the place of the missing beat in the FIFO.
          push_nxt = 1'b1;
          entry.err = 1'b1;
          entry.last = 1'b1;
          evt_nxt[EV_DS_UNDERRUN] = 1'b1;
          state_nxt = IN_SKIP;
        end
      end

      IN_SKIP: begin
        if (accept && i_tlast) begin
          discard_nxt = 1'b0;
          state_nxt   = IN_IDLE;
        end
      end

      default: state_nxt = IN_IDLE;
    endcase
  end

  // PER-LINK EVENT
  // An error inside a frame belongs to the link of the frame's first beat.
  always_comb begin
    link_evt_nxt       = '0;
    link_evt_nxt.inc   = 3'd1;
    link_evt_nxt.link  = state_r == IN_IDLE ? link : frame_link_r;
    link_evt_nxt.valid = evt_nxt != '0 && !(state_r == IN_IDLE ? bcast : frame_bcast_r);
    if (evt_nxt[EV_DS_UNREG_DROP]) link_evt_nxt.cnt = MIB_DS_UNREG_DROP;
    else if (evt_nxt[EV_DS_OVERSIZE]) link_evt_nxt.cnt = MIB_DS_OVERSIZE;
    else if (evt_nxt[EV_DS_CLIENT_ERR]) link_evt_nxt.cnt = MIB_DS_CLIENT_ERR;
    else if (evt_nxt[EV_DS_UNDERRUN]) link_evt_nxt.cnt = MIB_DS_UNDERRUN;
    else link_evt_nxt.cnt = MIB_DS_RESET_DISCARD;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_link_r  <= '0;
      frame_bcast_r <= 1'b0;
      link_evt_r    <= '0;
    end else begin
      if (accept && state_r == IN_IDLE) begin
        frame_link_r  <= link;
        frame_bcast_r <= bcast;
      end
      link_evt_r <= link_evt_nxt;
    end
  end

  assign o_link_evt = link_evt_r;

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IN_IDLE;
      discard_r <= 1'b1;
      count_r <= '0;
      tready_r <= 1'b0;
      push_valid_r <= 1'b0;
      evt_r <= '0;
    end else begin
      state_r <= state_nxt;
      discard_r <= discard_nxt;
      count_r <= count_nxt;
      tready_r <= !i_sweep_busy && 32'(i_level) + 32'(push_valid_r) + 32'(push_nxt) <= READY_LEVEL;
      push_valid_r <= push_nxt;
      evt_r <= evt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_nxt) push_r <= entry;
  end

  assign o_tready = tready_r;
  assign o_push_valid = push_valid_r;
  assign o_push = push_r;
  assign o_evt = evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_busy |=> !o_tready)
  else $error("bat_ds_mac_ingress: TREADY high during the sweep");

  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_valid_r |-> i_level < LEVEL_W'(FIFO_DEPTH))
  else $error("bat_ds_mac_ingress: push into a full FIFO");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= OVERSIZE_AT + 1'b1)
  else $error("bat_ds_mac_ingress: frame passed the oversize beat");

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(evt_r))
  else $error("bat_ds_mac_ingress: two events in one cycle");
`endif

endmodule
