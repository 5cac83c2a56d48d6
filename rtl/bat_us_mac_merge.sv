// Second source of the upstream MAC: 1G messages, port events and link lane 3.
module bat_us_mac_merge
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep_busy,

    // 10G messages, offered for one cycle
    input logic      i_msg10_valid,
    input mpcp_msg_t i_msg10,

    // 1G path
    input logic       i_msg1g_valid,
    input mpcp_msg_t  i_msg1g,
    input us1g_out_t  i_out1g,
    input us1g_drop_t i_code1g,

    // Control plane
    output logic       o_msg_valid,
    output mpcp_msg_t  o_msg,
    input  logic       i_msg_ready,
    output logic       o_rpt_valid,
    output report_wr_t o_rpt,
    input  logic       i_rpt_ready,

    output evt1g_vec_t o_evt1g,
    output link_evt_t  o_link1g
);

  localparam int MSG_DEPTH = 4;
  localparam int OUTCOME_DEPTH = 4;
  localparam int LANE_GAP = 8;  // cycles from one lane 3 event to the next
  localparam int CODE_MAX = 7;

  typedef struct packed {
    llid_t llid;
    mib_e  cnt;
  } outcome_t;

  // 1G MESSAGE QUEUE
  logic msg1g_waiting;
  mpcp_msg_t msg1g_head;
  logic offer1g;
  logic taken1g;
  logic msg_room;
  logic [2:0] msg_level;

  assign offer1g = msg1g_waiting && !i_msg10_valid && !i_sweep_busy;
  assign taken1g = i_msg_ready && (msg1g_head.kind != MSG_REPORT || i_rpt_ready);

  bat_fifo #(
      .WIDTH($bits(mpcp_msg_t)),
      .DEPTH(MSG_DEPTH)
  ) u_msg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_msg1g_valid),
      .i_data (i_msg1g),
      .o_ready(msg_room),
      .o_valid(msg1g_waiting),
      .o_data (msg1g_head),
      .i_ready(offer1g),
      .o_level(msg_level)
  );

  // The 10G message always has the cycle it is offered in
  assign o_msg_valid = i_msg10_valid || offer1g;
  assign o_msg = i_msg10_valid ? i_msg10 : msg1g_head;
  assign o_rpt_valid = o_msg_valid && o_msg.kind == MSG_REPORT;
  assign o_rpt = '{llid: o_msg.llid, bytes: o_msg.report};

  // PORT EVENTS
  // Every 1G port event pulses in the cycle of its cause, none waits
  function automatic int ev1g(input evt_e e);
    return int'(e) - EV1G_BASE;
  endfunction

  always_comb begin
    o_evt1g = '0;
    o_evt1g[ev1g(EV_US_CODE_DROP)] = i_code1g.valid;
    o_evt1g[ev1g(EV_US_MPCP)] = offer1g && taken1g;
    o_evt1g[ev1g(EV_US_MPCP_DROP)] = (offer1g && !taken1g) ||
        (i_out1g.valid && i_out1g.reason == OUT1G_MPCP_DROP);
    o_evt1g[ev1g(EV_US_CRC8_DROP)] = i_out1g.valid && i_out1g.reason == OUT1G_CRC8;
    o_evt1g[ev1g(EV_US_LLID_DROP)] = i_out1g.valid && i_out1g.reason == OUT1G_LLID;
    o_evt1g[ev1g(EV_US_FCS_DROP)] = i_out1g.valid && i_out1g.reason == OUT1G_FCS;
    o_evt1g[ev1g(EV_US_OVERFLOW_DROP)] = i_out1g.valid && i_out1g.reason == OUT1G_OVERFLOW;
  end

  // OUTCOME QUEUE
  // A frame's outcome and the count of an offered message go to the link of
  // the window, unless it was a discovery window.
  logic outcome_push;
  outcome_t outcome_in;
  logic offer_push;
  outcome_t offer_in;
  logic drop_push;
  outcome_t drop_in;

  always_comb begin
    drop_push = i_out1g.valid && !i_out1g.disc && i_out1g.reason != OUT1G_CLIENT
        && i_out1g.reason != OUT1G_MPCP;
    drop_in.llid = i_out1g.llid;
    case (i_out1g.reason)
      OUT1G_CRC8: drop_in.cnt = MIB_US_CRC8_DROP;
      OUT1G_LLID: drop_in.cnt = MIB_US_LLID_DROP;
      OUT1G_FCS: drop_in.cnt = MIB_US_FCS_DROP;
      OUT1G_MPCP_DROP: drop_in.cnt = i_out1g.marked ? MIB_US_FEC_MARKED : MIB_MPCP_DROP;
      default: drop_in.cnt = MIB_US_OVERFLOW_DROP;
    endcase

    offer_push = offer1g && !msg1g_head.disc;
    offer_in.llid = msg1g_head.llid;
    if (!taken1g) offer_in.cnt = MIB_MPCP_DROP;
    else if (msg1g_head.kind == MSG_REPORT) offer_in.cnt = MIB_MPCP_REPORT;
    else if (msg1g_head.kind == MSG_REG_REQ) offer_in.cnt = MIB_MPCP_REG_REQ;
    else offer_in.cnt = MIB_MPCP_REG_ACK;

    outcome_push = drop_push || offer_push;
    outcome_in   = drop_push ? drop_in : offer_in;
  end

  logic outcome_waiting;
  outcome_t outcome_head;
  logic outcome_take;
  logic outcome_room;
  logic [2:0] outcome_level;

  bat_fifo #(
      .WIDTH($bits(outcome_t)),
      .DEPTH(OUTCOME_DEPTH)
  ) u_outcome_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(outcome_push),
      .i_data (outcome_in),
      .o_ready(outcome_room),
      .o_valid(outcome_waiting),
      .o_data (outcome_head),
      .i_ready(outcome_take),
      .o_level(outcome_level)
  );

  // CODING ENTRY
  // Coding drops of one link add up here until the lane takes them.
  logic code_r;
  llid_t code_link_r;
  logic [2:0] code_count_r;
  logic code_take;
  logic code_in;

  assign code_in = i_code1g.valid && !i_code1g.disc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r       <= 1'b0;
      code_link_r  <= '0;
      code_count_r <= '0;
    end else if (code_in && (!code_r || code_take)) begin
      code_r       <= 1'b1;
      code_link_r  <= i_code1g.llid;
      code_count_r <= 3'd1;
    end else if (code_in) begin
      code_count_r <= code_count_r + 1'b1;
    end else if (code_take) begin
      code_r <= 1'b0;
    end
  end

  // LANE 3
  logic [2:0] lane_wait_r;
  logic lane_free;

  assign lane_free = lane_wait_r == '0;
  assign outcome_take = lane_free && outcome_waiting;
  assign code_take = lane_free && !outcome_waiting && code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_wait_r <= '0;
      o_link1g    <= '0;
    end else begin
      if (outcome_take || code_take) lane_wait_r <= 3'(LANE_GAP - 1);
      else if (!lane_free) lane_wait_r <= lane_wait_r - 1'b1;

      o_link1g.valid  <= outcome_take || code_take;
      o_link1g.link   <= outcome_take ? outcome_head.llid : code_link_r;
      o_link1g.cnt    <= outcome_take ? outcome_head.cnt : MIB_US_CODE_DROP;
      o_link1g.inc    <= outcome_take ? 3'd1 : code_count_r;
      o_link1g.bytes  <= '0;
      o_link1g.marked <= 1'b0;
    end
  end

  // The queues' levels are only watched in simulation
  logic unused_levels;
  assign unused_levels = ^{msg_level, outcome_level};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_msg_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msg1g_valid |-> msg_room)
  else $error("bat_us_mac_merge: 1G message offered to a full queue");

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(offer1g && i_out1g.valid && i_out1g.reason != OUT1G_CLIENT && i_out1g.reason != OUT1G_MPCP))
  else $error("bat_us_mac_merge: frame outcome and message count in one cycle");

  a_outcome_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outcome_push |-> outcome_room)
  else $error("bat_us_mac_merge: outcome offered to a full queue");

  a_code_one_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      code_in && code_r && !code_take |-> i_code1g.llid == code_link_r)
  else $error("bat_us_mac_merge: coding drop of another link while the coding entry waits");

  a_code_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      code_in && code_r && !code_take |-> code_count_r < 3'(CODE_MAX))
  else $error("bat_us_mac_merge: coding entry would pass its count");

  a_lane_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_link1g.valid |=> !o_link1g.valid [* LANE_GAP - 1])
  else $error("bat_us_mac_merge: lane 3 events closer than 8 cycles");
`endif

endmodule
