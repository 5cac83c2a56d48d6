// Ownership of every LLID across the free list, the link states and quarantine.
module bat_fv_disc_chk
  import bat_pkg::*;
#(
    parameter  int LLIDS   = LLID_N,
    localparam int PTR_W   = $clog2(LLIDS),
    localparam int LEVEL_W = $clog2(LLIDS + 1)
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    // Free list
    input logic                free_push,
    input llid_t               free_push_llid,
    input logic                free_room,
    input logic                free_pop,
    input llid_t               free_head,
    input logic  [LEVEL_W-1:0] free_level,
    input llid_t               free_mem      [LLIDS],
    input logic  [  PTR_W-1:0] free_rd_ptr,
    input logic  [  PTR_W-1:0] free_wr_ptr,

    // Link states
    input logic [LLID_N-1:0] registering,
    input logic [LLID_N-1:0] registered,
    input logic [LLID_N-1:0] out_active,
    input logic [LLID_N-1:0] out_registered,

    // Deregistration and quarantine
    input logic                dereg_fire,
    input llid_t               dereg_llid,
    input logic                release_fire,
    input llid_t               quar_head_llid,
    input llid_t               quar_mem      [LLIDS],
    input logic  [  PTR_W-1:0] quar_rd_ptr,
    input logic  [  PTR_W-1:0] quar_build_ptr,
    input logic  [  PTR_W-1:0] quar_wr_ptr,
    input logic  [LEVEL_W-1:0] quar_count,
    input logic  [LEVEL_W-1:0] quar_built,
    input logic                build_rd_r,
    input llid_t               build_llid_r,
    input llid_t               sweep_llid_r,
    input logic  [        1:0] slot_r,

    // REGISTER FIFO input
    input logic      reg_push,
    input reg_desc_t reg_push_desc,
    input logic      reg_room
);

  localparam logic [1:0] SLOT_SWEEP = 2'd0;

  typedef enum logic [1:0] {
    OWN_NONE = 2'd0,  // not yet swept into the list since reset
    OWN_LIST = 2'd1,
    OWN_LINK = 2'd2,  // REGISTERING or REGISTERED
    OWN_QUAR = 2'd3
  } own_e;

  // SHADOW OWNERSHIP
  // Each LLID has exactly one owner. The shadow follows the list pushes and
  // pops, the deregistrations and the deregister REGISTERs that leave for
  // the REGISTER FIFO.
  own_e own_r[LLIDS];
  logic [LLIDS-1:0] built_r;  // deregister REGISTER queued
  logic dereg_queued;
  llid_t dereg_queued_llid;

  assign dereg_queued = reg_push && reg_push_desc.flags == REG_FLAG_DEREGISTER;
  assign dereg_queued_llid = reg_push_desc.llid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < LLIDS; l++) own_r[l] <= OWN_NONE;
      built_r <= '0;
    end else begin
      if (free_pop) own_r[free_head] <= OWN_LINK;
      if (dereg_fire) begin
        own_r[dereg_llid]   <= OWN_QUAR;
        built_r[dereg_llid] <= 1'b0;
      end
      if (dereg_queued) built_r[dereg_queued_llid] <= 1'b1;
      if (free_push) own_r[free_push_llid] <= OWN_LIST;
    end
  end

  // COUNTS
  logic [LEVEL_W-1:0] n_none;
  logic [LEVEL_W-1:0] n_list;
  logic [LEVEL_W-1:0] n_quar;

  always_comb begin
    n_none = '0;
    n_list = '0;
    n_quar = '0;
    for (int l = 0; l < LLIDS; l++) begin
      n_none += LEVEL_W'(own_r[l] == OWN_NONE);
      n_list += LEVEL_W'(own_r[l] == OWN_LIST);
      n_quar += LEVEL_W'(own_r[l] == OWN_QUAR);
    end
  end

  // LIST AND FIFO CONTENTS
  // Occurrences of each LLID in the free list, the quarantine FIFO and its
  // built part, counted from the RAM slots that the pointers cover.
  logic [LEVEL_W-1:0] free_seen [LLIDS];
  logic [LEVEL_W-1:0] quar_seen [LLIDS];
  logic [LEVEL_W-1:0] built_seen[LLIDS];
  logic [  LLIDS-1:0] in_range;

  always_comb begin
    logic [PTR_W-1:0] offset;
    for (int l = 0; l < LLIDS; l++) begin
      free_seen[l]  = '0;
      quar_seen[l]  = '0;
      built_seen[l] = '0;
    end
    in_range = '1;
    for (int slot = 0; slot < LLIDS; slot++) begin
      offset = PTR_W'(slot) - free_rd_ptr;
      if (LEVEL_W'(offset) < free_level || free_level == LEVEL_W'(LLIDS)) begin
        in_range[slot] = in_range[slot] && 32'(free_mem[slot]) < LLIDS;
        free_seen[free_mem[slot][PTR_W-1:0]] += 1'b1;
      end
      offset = PTR_W'(slot) - quar_rd_ptr;
      if (LEVEL_W'(offset) < quar_count || quar_count == LEVEL_W'(LLIDS)) begin
        in_range[slot] = in_range[slot] && 32'(quar_mem[slot]) < LLIDS;
        quar_seen[quar_mem[slot][PTR_W-1:0]] += 1'b1;
      end
      if (LEVEL_W'(offset) < quar_built || quar_built == LEVEL_W'(LLIDS)) begin
        built_seen[quar_mem[slot][PTR_W-1:0]] += 1'b1;
      end
    end
  end

  // PROPERTIES
  logic pop_listed;
  logic push_room;
  logic push_source;
  logic dereg_linked;
  logic release_built;
  logic build_once;
  logic counts;
  logic link_states;
  logic outputs_match;
  logic sweep_fill;
  logic free_exact;
  logic quar_exact;
  logic pointers;
  logic build_pending;
  logic llid_range;

  always_comb begin
    // A popped LLID was in the list, a pushed one was not
    pop_listed = !free_pop || own_r[free_head[PTR_W-1:0]] == OWN_LIST;
    push_room  = !free_push || free_room;
    if (i_sweep_busy) push_source = !free_push || own_r[free_push_llid[PTR_W-1:0]] == OWN_NONE;
    else push_source = !free_push || (release_fire && free_push_llid == quar_head_llid);

    // Deregistration takes a link's LLID, release a quarantined one whose
    // deregister REGISTER is queued, and that REGISTER is queued once
    dereg_linked = !dereg_fire || own_r[dereg_llid[PTR_W-1:0]] == OWN_LINK;
    release_built = !release_fire || (own_r[quar_head_llid[PTR_W-1:0]] == OWN_QUAR
        && built_r[quar_head_llid[PTR_W-1:0]]);
    build_once = !dereg_queued || (reg_room && own_r[dereg_queued_llid[PTR_W-1:0]] == OWN_QUAR
        && !built_r[dereg_queued_llid[PTR_W-1:0]]);

    // Nothing lost: after the sweep every LLID has an owner, and the list,
    // the link states and the quarantine FIFO agree with the shadow
    counts = i_sweep_busy || (n_none == '0 && n_list == free_level && n_quar == quar_count);
    link_states = 1'b1;
    for (int l = 0; l < LLIDS; l++) begin
      link_states = link_states && (own_r[l] == OWN_LINK) == (registering[l] || registered[l])
          && !(registering[l] && registered[l]);
    end
    outputs_match = out_active == (registering | registered) && out_registered == registered;
    sweep_fill = 1'b1;
    if (i_sweep_busy) begin
      sweep_fill = free_level == LEVEL_W'(i_sweep_addr) && quar_count == '0;
      for (int l = 0; l < LLIDS; l++) begin
        sweep_fill = sweep_fill && own_r[l] == (32'(l) < 32'(i_sweep_addr) ? OWN_LIST : OWN_NONE);
      end
    end

    // Lemmas: the FIFO slots hold exactly the shadow's sets, in range
    free_exact = &in_range;
    quar_exact = 1'b1;
    for (int l = 0; l < LLIDS; l++) begin
      free_exact = free_exact && free_seen[l] == LEVEL_W'(own_r[l] == OWN_LIST);
      quar_exact = quar_exact && quar_seen[l] == LEVEL_W'(own_r[l] == OWN_QUAR)
          && built_seen[l] == LEVEL_W'(own_r[l] == OWN_QUAR && built_r[l]);
    end
    pointers = 32'(free_level) <= LLIDS && free_wr_ptr == free_rd_ptr + PTR_W'(free_level)
        && quar_built <= quar_count && 32'(quar_count) <= LLIDS
        && quar_build_ptr == quar_rd_ptr + PTR_W'(quar_built)
        && quar_wr_ptr == quar_rd_ptr + PTR_W'(quar_count);
    build_pending = !build_rd_r || (slot_r == SLOT_SWEEP && quar_built < quar_count
        && build_llid_r == quar_mem[quar_build_ptr]);
    llid_range = 32'(sweep_llid_r) < LLIDS;
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_pop_listed : assert (pop_listed);
      a_push_room : assert (push_room);
      a_push_source : assert (push_source);
      a_dereg_linked : assert (dereg_linked);
      a_release_built : assert (release_built);
      a_build_once : assert (build_once);
      a_counts : assert (counts);
      a_link_states : assert (link_states);
      a_outputs_match : assert (outputs_match);
      a_sweep_fill : assert (sweep_fill);
      a_free_exact : assert (free_exact);
      a_quar_exact : assert (quar_exact);
      a_pointers : assert (pointers);
      a_build_pending : assert (build_pending);
      a_llid_range : assert (llid_range);
    end
  end
`else
  a_pop_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_listed)
  else $error("disc check: LLID %0d taken from the list while not free", $sampled(free_head));

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_room)
  else $error("disc check: LLID %0d pushed into a full list", $sampled(free_push_llid));

  a_push_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_source)
  else $error("disc check: LLID %0d pushed by no sweep or release", $sampled(free_push_llid));

  a_dereg_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dereg_linked)
  else $error("disc check: LLID %0d deregistered while not linked", $sampled(dereg_llid));

  a_release_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_built)
  else $error("disc check: LLID %0d released before its REGISTER", $sampled(quar_head_llid));

  a_build_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) build_once)
  else $error("disc check: deregister REGISTER for LLID %0d not owed", $sampled(dereg_queued_llid));

  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts)
  else $error("disc check: owner counts differ from the list or the quarantine FIFO");

  a_link_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_states)
  else $error("disc check: link states disagree with the shadow");

  a_outputs_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outputs_match)
  else $error("disc check: state outputs disagree with the link states");

  a_sweep_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_fill)
  else $error("disc check: list differs from the LLIDs swept so far");

  a_free_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_exact)
  else $error("disc check: free list entries differ from the free LLIDs");

  a_quar_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quar_exact)
  else $error("disc check: quarantine FIFO entries differ from the quarantined LLIDs");

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pointers)
  else $error("disc check: list or quarantine pointers disagree with the counts");

  a_build_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) build_pending)
  else $error("disc check: deregister REGISTER read does not match the build pointer");

  a_llid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) llid_range)
  else $error("disc check: LLID register past the table");
`endif

endmodule
