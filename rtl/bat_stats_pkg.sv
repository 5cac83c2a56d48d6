// Types and counter placement of the per-link statistics RAMs.
package bat_stats_pkg;

  import bat_pkg::*;

  localparam int CNT_W = 32;
  localparam int OCTET_W = 48;
  localparam int FIELD_W = 4;  // field index in a bank word
  localparam int SLOW_DEPTH = 4;  // queue of each slow lane

  // GROUPS AND BANKS
  // Each group has a slow bank and two fast banks. The fast banks hold
  // partial counts of the fast lane's counters, and a count is their sum.
  localparam int GROUPS = 3;
  localparam int G_DS = 0;
  localparam int G_US = 1;
  localparam int G_CTL = 2;
  localparam int BANKS = 3;
  localparam int B_SLOW = 0;
  localparam int B_FAST0 = 1;
  localparam int B_FAST1 = 2;

  localparam int DS_SLOW_FIELDS = 1;  // DS_FRAMES, then the octets
  localparam int DS_FAST_FIELDS = 5;  // DS_UNREG_DROP to DS_RESET_DISCARD
  localparam int US_SLOW_FIELDS = 10;  // US_FRAMES, drops, MPCP, then the octets
  localparam int US_FAST_FIELDS = 1;  // US_CODE_DROP
  localparam int CTL_SLOW_FIELDS = 4;  // BURST_OK to BURST_DEREG
  localparam int CTL_FAST_FIELDS = 1;  // GRANTS

  localparam int DS_SLOW_N = 1;
  localparam int US_SLOW_N = 3;  // outcome, delivered and 1G lanes
  localparam int CTL_SLOW_N = 3;

  // The US slow word ends with the 1G part of US_CODE_DROP, after the octets
  localparam int WORD_MAX = US_SLOW_FIELDS * CNT_W + OCTET_W + CNT_W;  // widest bank word

  typedef enum logic [1:0] {
    OP_EVENT = 2'd0,  // add to the fields
    OP_READ  = 2'd1,  // capture the word
    OP_SNAP  = 2'd2   // capture the word and zero it
  } op_kind_e;

  // One RAM operation
  typedef struct packed {
    op_kind_e                 kind;
    llid_t                    link;
    logic [FIELD_W-1:0]       field;        // grows by inc
    logic [2:0]               inc;
    logic                     extra;        // extra_field grows by one as well
    logic [FIELD_W-1:0]       extra_field;
    logic [FRAME_BYTES_W-1:0] bytes;        // added to the octets
  } op_t;

  // Where counter k lives
  typedef struct packed {
    logic               valid;   // k is a counter
    logic [1:0]         group;
    logic               fast;    // in the fast banks
    logic [FIELD_W-1:0] field;
    logic               octets;  // one half of the octet counter
    logic               high;    // its bits [47:32]
    logic               tail;    // a further part at the end of the slow word
  } place_t;

  function automatic place_t mib_place(input logic [4:0] k);
    place_t p;
    p = '0;
    p.valid = 32'(k) < MIB_N;
    case (k)
      MIB_DS_FRAMES: p.group = 2'(G_DS);
      MIB_DS_OCTETS_LO, MIB_DS_OCTETS_HI: begin
        p.group  = 2'(G_DS);
        p.octets = 1'b1;
        p.high   = k == MIB_DS_OCTETS_HI;
      end
      MIB_DS_UNREG_DROP, MIB_DS_OVERSIZE, MIB_DS_CLIENT_ERR, MIB_DS_UNDERRUN,
      MIB_DS_RESET_DISCARD: begin
        p.group = 2'(G_DS);
        p.fast  = 1'b1;
        p.field = FIELD_W'(k - MIB_DS_UNREG_DROP);
      end
      MIB_US_FRAMES: p.group = 2'(G_US);
      MIB_US_OCTETS_LO, MIB_US_OCTETS_HI: begin
        p.group  = 2'(G_US);
        p.octets = 1'b1;
        p.high   = k == MIB_US_OCTETS_HI;
      end
      MIB_US_CRC8_DROP, MIB_US_LLID_DROP, MIB_US_FCS_DROP: begin
        p.group = 2'(G_US);
        p.field = FIELD_W'(k - MIB_US_CRC8_DROP + 5'd1);
      end
      MIB_US_CODE_DROP: begin
        p.group = 2'(G_US);
        p.fast  = 1'b1;
        p.tail  = 1'b1;
      end
      MIB_US_FEC_MARKED, MIB_US_OVERFLOW_DROP, MIB_MPCP_REPORT, MIB_MPCP_REG_REQ, MIB_MPCP_REG_ACK,
      MIB_MPCP_DROP: begin
        p.group = 2'(G_US);
        p.field = FIELD_W'(k - MIB_US_FEC_MARKED + 5'd4);
      end
      MIB_GRANTS: begin
        p.group = 2'(G_CTL);
        p.fast  = 1'b1;
      end
      default: begin
        p.group = 2'(G_CTL);
        p.field = FIELD_W'(k - MIB_BURST_OK);
      end
    endcase
    return p;
  endfunction

  function automatic int slow_fields(input int group);
    if (group == G_DS) return DS_SLOW_FIELDS;
    if (group == G_US) return US_SLOW_FIELDS;
    return CTL_SLOW_FIELDS;
  endfunction

  // Count of counter k held by one bank word, zero when the bank has no part of it
  function automatic logic [CNT_W-1:0] bank_count(
      input int group, input logic fast, input logic [WORD_MAX-1:0] word, input logic [4:0] k);
    place_t p;
    logic [OCTET_W-1:0] octets;
    p = mib_place(k);
    octets = word[slow_fields(group)*CNT_W+:OCTET_W];
    if (!p.valid || int'(p.group) != group) return '0;
    if (!fast && p.tail) return word[slow_fields(group)*CNT_W+OCTET_W+:CNT_W];
    if (p.fast != fast) return '0;
    if (p.octets) return p.high ? CNT_W'(octets[OCTET_W-1:CNT_W]) : octets[CNT_W-1:0];
    for (int f = 0; f < WORD_MAX / CNT_W; f++) begin
      if (int'(p.field) == f) return word[f*CNT_W+:CNT_W];
    end
    return '0;
  endfunction

  // RAM operation of one event
  function automatic op_t event_op(input link_evt_t e);
    op_t    op;
    place_t p;
    place_t q;
    p              = mib_place(e.cnt);
    q              = mib_place(MIB_US_FEC_MARKED);
    op             = '0;
    op.kind        = OP_EVENT;
    op.link        = e.link;
    op.field       = p.field;
    op.inc         = e.inc;
    op.extra       = e.marked;
    op.extra_field = q.field;
    op.bytes       = e.bytes;
    return op;
  endfunction

  // RAM operation of a 1G lane event, whose coding drops go to the tail
  function automatic op_t event_op_1g(input link_evt_t e);
    op_t op;
    op = event_op(e);
    if (e.cnt == MIB_US_CODE_DROP) op.field = FIELD_W'(US_SLOW_FIELDS);
    return op;
  endfunction

endpackage
