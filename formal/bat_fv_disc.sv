// Proof harness of LLID ownership in the discovery unit at a small table size.
module bat_fv_disc
  import bat_pkg::*;
#(
    parameter int LLIDS = 4  // a power of two
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input cfg_t         i_cfg,
    input time_t        i_now,
    input logic         i_msg_valid,
    input mpcp_msg_t    i_msg,
    input logic         i_req_ready,
    input logic         i_place_valid,
    input grant_place_t i_place,
    input tq_t          i_horizon,
    input logic         i_reg_ready,
    input logic         i_reg_sent_valid,
    input reg_desc_t    i_reg_sent,
    input logic         i_hdereg_valid,
    input llid_t        i_hdereg_llid,
    input logic         i_host_valid,
    input host_req_t    i_host
);

  localparam int PTR_W = $clog2(LLIDS);

  // SWEEP
  // Busy through reset and for one cycle per LLID after it, as bat_time
  // drives it at full size.
  logic sweep_busy_r;
  logic [PTR_W-1:0] sweep_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_busy_r <= 1'b1;
      sweep_addr_r <= '0;
    end else if (sweep_busy_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (sweep_addr_r == PTR_W'(LLIDS - 1)) sweep_busy_r <= 1'b0;
    end
  end

  logic msg_ready;
  logic req_valid;
  grant_req_t req;
  logic rtt_wr_valid;
  rtt_wr_t rtt_wr;
  logic reg_valid;
  reg_desc_t reg_desc;
  logic [LLID_N-1:0] llid_registered;
  logic [LLID_N-1:0] llid_active;
  llid_t last_reg;
  llid_t last_dereg;
  logic disc_hold;
  logic hdereg_ready;
  logic host_ack;
  logic [31:0] host_rdata;
  evt_vec_t evt;

  bat_disc #(
      .LLIDS(LLIDS)
  ) u_disc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_now            (i_now),
      .i_sweep_busy     (sweep_busy_r),
      .i_sweep_addr     (llid_t'(sweep_addr_r)),
      .i_msg_valid      (i_msg_valid),
      .i_msg            (i_msg),
      .o_msg_ready      (msg_ready),
      .o_req_valid      (req_valid),
      .o_req            (req),
      .i_req_ready      (i_req_ready),
      .i_place_valid    (i_place_valid),
      .i_place          (i_place),
      .i_horizon        (i_horizon),
      .o_rtt_wr_valid   (rtt_wr_valid),
      .o_rtt_wr         (rtt_wr),
      .o_reg_valid      (reg_valid),
      .o_reg            (reg_desc),
      .i_reg_ready      (i_reg_ready),
      .i_reg_sent_valid (i_reg_sent_valid),
      .i_reg_sent       (i_reg_sent),
      .o_llid_registered(llid_registered),
      .o_llid_active    (llid_active),
      .o_last_reg       (last_reg),
      .o_last_dereg     (last_dereg),
      .o_disc_hold      (disc_hold),
      .i_hdereg_valid   (i_hdereg_valid),
      .i_hdereg_llid    (i_hdereg_llid),
      .o_hdereg_ready   (hdereg_ready),
      .i_host_valid     (i_host_valid),
      .i_host           (i_host),
      .o_host_ack       (host_ack),
      .o_host_rdata     (host_rdata),
      .o_evt            (evt)
  );

  // ENVIRONMENT
  // Time, configuration, horizon, messages and handshakes are free, which
  // covers every order of events. Only the LLIDs are kept inside the table
  // and host reads out of the sweep.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (32'(i_msg.llid) < LLIDS);
    assume (32'(i_hdereg_llid) < LLIDS);
    assume (32'(i_host.llid) < LLIDS);
    assume (32'(i_reg_sent.llid) < LLIDS);
    assume (32'(i_place.llid) < LLIDS);
    if (sweep_busy_r) assume (!i_host_valid);
  end

  // FIFO LEMMAS
  // Queued messages name LLIDs of the table, and the REGISTER FIFO holds no
  // more than its depth, so the induction step does not start from a state
  // that the inputs cannot reach.
  localparam int MSG_PTR_W = $clog2(MSG_FIFO_DEPTH);
  localparam int MSG_LEVEL_W = $clog2(MSG_FIFO_DEPTH + 1);

  logic msg_queue_ok;

  always_comb begin
    logic [MSG_PTR_W-1:0] offset;
    mpcp_msg_t entry;
    msg_queue_ok = 32'(u_disc.u_msg_fifo.level_r) <= MSG_FIFO_DEPTH
        && u_disc.u_msg_fifo.wr_ptr_r
        == u_disc.u_msg_fifo.rd_ptr_r + MSG_PTR_W'(u_disc.u_msg_fifo.level_r);
    for (int slot = 0; slot < MSG_FIFO_DEPTH; slot++) begin
      offset = MSG_PTR_W'(slot) - u_disc.u_msg_fifo.rd_ptr_r;
      if (MSG_LEVEL_W'(offset) < u_disc.u_msg_fifo.level_r
          || 32'(u_disc.u_msg_fifo.level_r) == MSG_FIFO_DEPTH) begin
        entry = u_disc.u_msg_fifo.mem[slot];
        msg_queue_ok = msg_queue_ok && 32'(entry.llid) < LLIDS;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_msg_queue : assert (msg_queue_ok);
      a_reg_queue : assert (32'(u_disc.u_reg_fifo.level_r) <= REG_FIFO_DEPTH);
    end
  end

  // COVER
  // Every way into quarantine, and one LLID through registration,
  // deregistration, quarantine and release
  logic sweep_timeout;
  logic sweep_no_ack;

  assign sweep_timeout = u_disc.sweep_dereg && llid_registered[u_disc.sweep_llid_r];
  assign sweep_no_ack  = u_disc.sweep_dereg && u_disc.registering[u_disc.sweep_llid_r];

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_dereg_host : cover (u_disc.hdereg_fire);
      c_dereg_onu : cover (u_disc.msg_pop && u_disc.msg_dereg && u_disc.msg.kind == MSG_REG_REQ);
      c_dereg_refused :
      cover (u_disc.msg_pop && u_disc.msg_dereg && u_disc.msg.kind == MSG_REG_ACK);
      c_dereg_timeout : cover (sweep_timeout);
      c_dereg_no_ack : cover (sweep_no_ack);
      c_two_quarantined : cover (u_disc.u_quar.count_r == 2 && u_disc.u_quar.built_r == 1);
      c_release : cover (u_disc.release_fire);
    end
  end

endmodule

bind bat_disc bat_fv_disc_chk #(
    .LLIDS(LLIDS)
) u_fv_chk (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_sweep_busy  (i_sweep_busy),
    .i_sweep_addr  (i_sweep_addr),
    .free_push     (free_push),
    .free_push_llid(free_push_llid),
    .free_room     (free_room),
    .free_pop      (free_pop),
    .free_head     (free_head),
    .free_level    (free_level),
    .free_mem      (u_free_fifo.mem),
    .free_rd_ptr   (u_free_fifo.rd_ptr_r),
    .free_wr_ptr   (u_free_fifo.wr_ptr_r),
    .registering   (registering),
    .registered    (registered_state),
    .out_active    (o_llid_active),
    .out_registered(o_llid_registered),
    .dereg_fire    (dereg_fire),
    .dereg_llid    (dereg_llid),
    .release_fire  (release_fire),
    .quar_head_llid(quar_head_llid),
    .quar_mem      (u_quar.llid_mem),
    .quar_rd_ptr   (u_quar.rd_ptr_r),
    .quar_build_ptr(u_quar.build_ptr_r),
    .quar_wr_ptr   (u_quar.wr_ptr_r),
    .quar_count    (u_quar.count_r),
    .quar_built    (u_quar.built_r),
    .build_rd_r    (build_rd_r),
    .build_llid_r  (build_llid_r),
    .sweep_llid_r  (sweep_llid_r),
    .slot_r        (slot_r),
    .reg_push      (reg_push),
    .reg_push_desc (reg_push_desc),
    .reg_room      (reg_room)
);
