// Shared types, field layouts and time arithmetic of Batna-OLT.
package bat_pkg;

  // LINE
  localparam int BLK_W = 66;  // one 64B/66B block
  localparam int SLOTS = 2;  // blocks per cycle
  localparam int PMA_W = BLK_W * SLOTS;
  localparam int FEC_BLK_W = 65;  // block with its sync header reduced to one bit
  localparam int CW_DATA = 27;  // data blocks per codeword
  localparam int CW_PAR = 4;  // parity blocks per codeword
  localparam int CW_BLKS = CW_DATA + CW_PAR;
  localparam int RS_N = 255;
  localparam int RS_K = 223;
  localparam int RS_T = 16;
  localparam int RS_PAR = RS_N - RS_K;  // 32 parity symbols
  localparam logic [8:0] RS_FIELD_POLY = 9'h11D;  // x^8+x^4+x^3+x^2+1, alpha = 2

  // Sync headers as stored in block bits [1:0], bit 0 leaves first
  localparam logic [1:0] SH_DATA = 2'b10;
  localparam logic [1:0] SH_CTRL = 2'b01;
  localparam logic [1:0] SH_PAR0 = 2'b00;  // parity blocks 0 and 3
  localparam logic [1:0] SH_PAR1 = 2'b11;  // parity blocks 1 and 2

  // Burst framing, bit 0 leaves first
  localparam logic [BLK_W-1:0] BURST_DELIM = 66'h3_522B_AA45_E99C_7E50;
  localparam logic [BLK_W-1:0] BURST_END_DELIM = 66'h2_2CE3_79BB_167C_A406;
  localparam logic [BLK_W-1:0] SYNC_PATTERN = 66'h1_5555_5555_5555_5555;
  localparam int BD_TOL_MAX = 8;

  // Scrambler x^58+x^39+1
  localparam int SCR_W = 58;
  localparam logic [SCR_W-1:0] DS_SCR_SEED = '1;

  // XGMII characters
  localparam logic [7:0] XC_IDLE = 8'h07;
  localparam logic [7:0] XC_START = 8'hFB;
  localparam logic [7:0] XC_TERM = 8'hFD;
  localparam logic [7:0] XC_ERROR = 8'hFE;

  // CLIENT INTERFACE
  localparam int AXIS_W = 128;
  localparam int AXIS_KEEP_W = AXIS_W / 8;
  localparam int AXIS_USER_W = 10;
  localparam int TUSER_LINK_LSB = 0;  // [7:0] link index
  localparam int TUSER_BCAST = 8;
  localparam int TUSER_ERR = 9;

  // LLIDS
  localparam int LLID_N = 256;
  localparam int LLID_W = 8;
  localparam logic [15:0] LLID_BCAST = 16'h7FFF;
  typedef logic [LLID_W-1:0] llid_t;

  // FRAMES
  localparam int FRAME_MIN = 64;  // with FCS
  localparam int FRAME_MAX = 2000;  // with FCS
  localparam int PREAMBLE_BYTES = 8;
  localparam int IPG_BYTES = 12;
  localparam logic [15:0] ETHERTYPE_MPCP = 16'h8808;
  localparam logic [47:0] MPCP_DA = 48'h01_80_C2_00_00_01;
  localparam logic [15:0] OPC_GATE = 16'h0002;
  localparam logic [15:0] OPC_REPORT = 16'h0003;
  localparam logic [15:0] OPC_REG_REQ = 16'h0004;
  localparam logic [15:0] OPC_REGISTER = 16'h0005;
  localparam logic [15:0] OPC_REG_ACK = 16'h0006;

  // REGISTER flags
  localparam logic [7:0] REG_FLAG_REGISTER = 8'h01;
  localparam logic [7:0] REG_FLAG_DEREGISTER = 8'h02;
  localparam logic [7:0] REG_FLAG_DENY = 8'h04;

  // REGISTER_REQ flags
  localparam logic [7:0] REQ_FLAG_REGISTER = 8'h01;
  localparam logic [7:0] REQ_FLAG_DEREGISTER = 8'h03;

  // REGISTER_ACK flags
  localparam logic [7:0] ACK_FLAG_NACK = 8'h00;
  localparam logic [7:0] ACK_FLAG_ACK = 8'h01;

  localparam int GATE_GRANTS_MAX = 4;

  // TIME
  // A time is {tq, fifth}: whole TQ modulo 2^32 plus fifths of a TQ (0..4).
  // Arrivals carry the line bit inside the fifth (0..32).
  localparam int FIFTHS_PER_CYCLE = 4;
  localparam int FIFTHS_PER_BLOCK = 2;
  localparam int BITS_PER_FIFTH = 33;
  localparam int BITS_PER_TQ = 165;
  localparam int L_DS_CYCLES = 10;  // ds_mac output to PMA transmit pins
  localparam int L_DS_TQ = 8;
  localparam int ONU_DELAY_MAX_TQ = 6400;  // one-way fiber delay at 20 km with Lds, rounded up

  typedef logic [31:0] tq_t;
  typedef logic [2:0] fifth_t;
  typedef logic [5:0] linebit_t;

  typedef struct packed {
    tq_t    tq;
    fifth_t fifth;
  } time_t;

  typedef struct packed {
    tq_t      tq;
    fifth_t   fifth;
    linebit_t lbit;
  } ltime_t;

  // Signed distance a - b in TQ, valid within 2^31 TQ
  function automatic logic signed [31:0] tq_diff(input tq_t a, input tq_t b);
    return $signed(a - b);
  endfunction

  function automatic logic tq_before(input tq_t a, input tq_t b);
    return tq_diff(a, b) < 0;
  endfunction

  // Add whole TQ and up to four fifths
  function automatic time_t time_add(input time_t t, input tq_t dtq, input fifth_t dfifth);
    time_t r;
    logic [3:0] f;
    f = {1'b0, t.fifth} + {1'b0, dfifth};
    if (f >= 4'd5) begin
      r.fifth = 3'(f - 4'd5);
      r.tq    = t.tq + dtq + 32'd1;
    end else begin
      r.fifth = f[2:0];
      r.tq    = t.tq + dtq;
    end
    return r;
  endfunction

  // Timestamp rule: nearest TQ, fifths 0..2 down, 3..4 up
  function automatic tq_t time_round(input time_t t);
    return t.tq + tq_t'(t.fifth >= 3'd3);
  endfunction

  // Line bits past the TQ boundary, 0..164
  function automatic logic [7:0] ltime_bits(input ltime_t t);
    return 8'(t.fifth) * 8'(BITS_PER_FIFTH) + 8'(t.lbit);
  endfunction

  // Nearest TQ of an arrival, 82 bits and below round down
  function automatic tq_t ltime_round(input ltime_t t);
    return t.tq + tq_t'(ltime_bits(t) >= 8'd83);
  endfunction

  // Signed a - b in line bits; the caller keeps |a - b| below 2^24 TQ
  function automatic logic signed [39:0] ltime_diff_bits(input ltime_t a, input ltime_t b);
    logic signed [39:0] dtq;
    dtq = 40'($signed(tq_diff(a.tq, b.tq)));
    return dtq * 40'sd165 + 40'($signed(
        {1'b0, ltime_bits(a)}
    )) - 40'($signed(
        {1'b0, ltime_bits(b)}
    ));
  endfunction

  // CRC-8 of the LLID preamble, x^8+x^2+x+1, bits taken LSB first
  function automatic logic [7:0] crc8_byte(input logic [7:0] crc, input logic [7:0] data);
    logic [7:0] c;
    logic       fb;
    c = crc;
    for (int i = 0; i < 8; i++) begin
      fb = c[7] ^ data[i];
      c  = {c[6:0], 1'b0} ^ (fb ? 8'h07 : 8'h00);
    end
    return c;
  endfunction

  // DOWNSTREAM MAC TO PCS
  typedef struct packed {
    logic [63:0] data;  // byte 0 in [7:0], first on the line
    logic [7:0]  ctrl;
  } xgmii_blk_t;

  // Sideband with each /S/ block, for the PCS assertions
  typedef struct packed {
    logic       sop;
    logic [4:0] phase;  // predicted codeword data position of the /S/ block
    logic [5:0] bound;  // predicted FEC buffer occupancy bound of the frame
  } ds_side_t;

  // UPSTREAM BLOCK STREAM
  typedef enum logic [1:0] {
    BK_DATA      = 2'd0,
    BK_LAST_DATA = 2'd1,  // last data block of its codeword
    BK_PARITY    = 2'd2
  } blk_kind_e;

  typedef struct packed {
    llid_t            llid;
    logic             disc;     // discovery window
    ltime_t           bd_time;  // BD arrival at the PMA receive pins
    logic [SCR_W-1:0] seed;
  } burst_tag_t;

  // One aligned block slot from bat_us_sync to bat_us_fec
  typedef struct packed {
    logic             valid;
    logic [BLK_W-1:0] blk;
    blk_kind_e        kind;
    logic             cw_start;     // first block of a codeword
    logic             burst_start;  // first block after the BD
    logic             burst_end;    // last parity block of the burst
  } us_slot_t;

  // One corrected data block from bat_us_fec to bat_us_mac
  typedef struct packed {
    logic             valid;
    logic [BLK_W-1:0] blk;          // still scrambled
    logic             bad;          // codeword uncorrectable
    logic             burst_start;
    logic             burst_end;    // last data block of the burst
  } fec_slot_t;

  // CONTROL PLANE DESCRIPTORS
  typedef struct packed {
    tq_t         start;  // ONU time
    logic [15:0] len;    // TQ
  } grant_t;

  typedef struct packed {
    logic                         disc;
    llid_t                        llid;
    logic [2:0]                   count;    // 1..4
    grant_t [GATE_GRANTS_MAX-1:0] grants;   // [0] first
    logic [8:0]                   win_idx;  // arrival list index of grants[0]
    logic                         rate_1g;  // discovery window for 1G ONUs
  } gate_desc_t;

  typedef struct packed {
    logic [8:0] win_idx;
    logic [2:0] count;
    logic       cancelled;
  } gate_done_t;

  typedef struct packed {
    logic [47:0] mac;      // DA
    llid_t       llid;
    logic [7:0]  flags;
    logic [7:0]  pending;
    logic        rate_1g;  // 1G overheads in place of the 10G ones
    logic        fec;      // upstream FEC requested of a 1G ONU
  } reg_desc_t;

  typedef struct packed {
    logic        disc;     // discovery window request
    llid_t       llid;
    logic [15:0] len;      // TQ, ONU-time length
    logic        last;     // closes a GATE group
    logic        rate_1g;  // discovery request for 1G ONUs
  } grant_req_t;

  // Placement of a bat_disc request, reported back to bat_disc
  typedef struct packed {
    logic  disc;
    llid_t llid;
    tq_t   start;  // OLT arrival time of the window start
    tq_t   stop;   // OLT arrival time of the window end
  } grant_place_t;

  // Expected-arrival list entry
  typedef struct packed {
    tq_t start;  // window start, OLT arrival time
    tq_t bd;  // expected BD arrival
    tq_t stop;  // window end
    llid_t llid;
    logic disc;
    logic cancelled;  // its GATE was not sent
    logic rate_1g;  // bd is then the expected first /S/
  } win_t;

  typedef enum logic [1:0] {
    MSG_REPORT  = 2'd0,
    MSG_REG_REQ = 2'd1,
    MSG_REG_ACK = 2'd2
  } mpcp_kind_e;

  typedef struct packed {
    mpcp_kind_e  kind;
    llid_t       llid;     // window's LLID
    logic        disc;     // arrived in a discovery window
    logic [47:0] mac;      // SA
    logic [15:0] rtt;      // TQ, Lds included
    logic [7:0]  flags;
    logic [7:0]  pending;
    logic [15:0] port;     // REGISTER_ACK echoed assigned port
    logic [31:0] report;   // REPORT queue bytes
    logic        rate_1g;  // from the 1G path
  } mpcp_msg_t;

  typedef struct packed {
    llid_t       llid;
    logic [31:0] bytes;
  } report_wr_t;

  typedef struct packed {
    llid_t       llid;
    logic [15:0] rtt;
  } rtt_wr_t;

  // Host LLID_CFG write passed to the allocator
  typedef struct packed {
    llid_t       llid;
    logic [31:0] data;
  } llid_cfg_wr_t;

  typedef struct packed {
    logic overload;  // the last pass left an LLID out
    logic busy;      // a pass is running
  } dba_status_t;

  // Host window into a unit's per-LLID RAM
  typedef struct packed {
    logic        write;
    logic [1:0]  sel;    // which table of the unit
    llid_t       llid;
    logic [31:0] wdata;
  } host_req_t;

  // CONFIGURATION
  typedef struct packed {
    logic             disc_en;
    logic [47:0]      olt_mac;
    logic [15:0]      laser_on;       // TQ
    logic [15:0]      laser_off;
    logic [15:0]      sync_time;
    logic [15:0]      guard;
    logic [7:0]       win_tol;        // TQ
    logic [3:0]       bd_tol;         // bit errors
    logic [15:0]      gate_lead;      // TQ
    tq_t              disc_period;
    logic [15:0]      disc_len;
    tq_t              onu_timeout;
    logic [15:0]      ack_len;
    logic [15:0]      rx_reset_lead;  // lead in use, TQ before the window start
    logic [SCR_W-1:0] us_seed;
    logic [16:0]      dba_cycle;      // TQ
    logic [31:0]      dba_poll;       // TQ
    logic [15:0]      laser_on_1g;    // TQ
    logic [15:0]      laser_off_1g;
    logic [15:0]      sync_time_1g;
    logic [1:0]       disc_rate;      // 0 10G, 1 1G, 2 both in turn
    logic             fec_1g;         // ask 1G ONUs for FEC
  } cfg_t;

  // PORT EVENTS
  // Each unit drives its own bits of an event vector; bat_stats_port counts them.
  typedef enum int {
    EV_DS_UNREG_DROP    = 0,
    EV_DS_OVERSIZE      = 1,
    EV_DS_CLIENT_ERR    = 2,
    EV_DS_UNDERRUN      = 3,
    EV_DS_RESET_DISCARD = 4,
    EV_DS_FRAME         = 5,
    EV_DS_GATE_SENT     = 6,
    EV_DS_GATE_CANCEL   = 7,
    EV_DS_REG_SENT      = 8,
    EV_FEC_BUF_FATAL    = 9,
    EV_BURST_OK         = 10,
    EV_BURST_MISSED     = 11,
    EV_BURST_UNEXPECTED = 12,
    EV_BURST_CUT        = 13,
    EV_BURST_DEREG      = 14,
    EV_COLLISION        = 15,
    EV_FEC_CW_OK        = 16,
    EV_FEC_CW_CORR      = 17,
    EV_FEC_CW_FAIL      = 18,
    EV_US_FRAME         = 19,
    EV_US_CRC8_DROP     = 20,
    EV_US_LLID_DROP     = 21,
    EV_US_FCS_DROP      = 22,
    EV_US_CODE_DROP     = 23,
    EV_US_FEC_MARKED    = 24,
    EV_US_OVERFLOW_DROP = 25,
    EV_US_MPCP          = 26,
    EV_US_MPCP_DROP     = 27,
    EV_REG_DONE         = 28,
    EV_DEREG            = 29,
    EV_DENY             = 30,
    EV_HGRANT_OVERFLOW  = 31
  } evt_e;
  localparam int EV_N = 32;
  typedef logic [EV_N-1:0] evt_vec_t;

  // 1G port events, bit k counted as event EV1G_BASE + k
  localparam int EV1G_BASE = EV_US_CRC8_DROP;
  localparam int EV1G_N = EV_US_MPCP_DROP - EV_US_CRC8_DROP + 1;
  typedef logic [EV1G_N-1:0] evt1g_vec_t;

  // PER-LINK COUNTERS
  // Counter k of a link in the MIB window. The octet counters are 48 bits and
  // take two words each.
  typedef enum logic [4:0] {
    MIB_DS_FRAMES        = 5'd0,
    MIB_DS_OCTETS_LO     = 5'd1,
    MIB_DS_OCTETS_HI     = 5'd2,
    MIB_DS_UNREG_DROP    = 5'd3,
    MIB_DS_OVERSIZE      = 5'd4,
    MIB_DS_CLIENT_ERR    = 5'd5,
    MIB_DS_UNDERRUN      = 5'd6,
    MIB_DS_RESET_DISCARD = 5'd7,
    MIB_US_FRAMES        = 5'd8,
    MIB_US_OCTETS_LO     = 5'd9,
    MIB_US_OCTETS_HI     = 5'd10,
    MIB_US_CRC8_DROP     = 5'd11,
    MIB_US_LLID_DROP     = 5'd12,
    MIB_US_FCS_DROP      = 5'd13,
    MIB_US_CODE_DROP     = 5'd14,
    MIB_US_FEC_MARKED    = 5'd15,
    MIB_US_OVERFLOW_DROP = 5'd16,
    MIB_MPCP_REPORT      = 5'd17,
    MIB_MPCP_REG_REQ     = 5'd18,
    MIB_MPCP_REG_ACK     = 5'd19,
    MIB_MPCP_DROP        = 5'd20,
    MIB_GRANTS           = 5'd21,
    MIB_BURST_OK         = 5'd22,
    MIB_BURST_MISSED     = 5'd23,
    MIB_BURST_CUT        = 5'd24,
    MIB_BURST_DEREG      = 5'd25
  } mib_e;
  localparam int MIB_N = 26;
  localparam int MIB_WORDS = 32;  // words per link in the MIB window
  localparam int FRAME_BYTES_W = 11;  // up to FRAME_MAX

  // One event of one link: counter cnt grows by inc. A frame event
  // (MIB_DS_FRAMES, MIB_US_FRAMES) also adds bytes to the octet counter, and
  // marked counts the frame in MIB_US_FEC_MARKED as well.
  typedef struct packed {
    logic                     valid;
    llid_t                    link;
    mib_e                     cnt;
    logic [2:0]               inc;
    logic [FRAME_BYTES_W-1:0] bytes;
    logic                     marked;
  } link_evt_t;

  // Lanes of the units' per-link event ports
  localparam int DS_LANES = 2;
  localparam int DS_LANE_INGRESS = 0;  // drops and errors at ingress
  localparam int DS_LANE_SENT = 1;  // frames sent, with their bytes
  localparam int US_LANES = 4;
  localparam int US_LANE_CODE = 0;  // coding drops, several per cycle
  localparam int US_LANE_OUTCOME = 1;  // check, MPCP and overflow outcomes
  localparam int US_LANE_DELIVER = 2;  // frames taken by the client
  localparam int US_LANE_1G = 3;  // 1G outcomes and coding drops
  localparam int SYNC_LANES = 3;
  localparam int SYNC_LANE_DELIM = 0;  // burst accepted or of an inactive LLID
  localparam int SYNC_LANE_MISSED = 1;
  localparam int SYNC_LANE_CUT = 2;

  // Host window into the per-link counters
  typedef struct packed {
    llid_t      link;
    logic [4:0] cnt;   // word k, 0 to 31
  } stats_host_t;

  // STATS_CMD write and STATS_STATUS
  typedef struct packed {
    logic  clear_all;
    logic  snapshot;
    llid_t link;
  } stats_cmd_t;

  typedef struct packed {
    llid_t snap_link;
    logic  busy;
  } stats_status_t;

  // Interrupt status bits
  localparam int IRQ_REG_DONE = 0;
  localparam int IRQ_DEREG = 1;
  localparam int IRQ_FEC_BUF_FATAL = 2;
  localparam int IRQ_DENY = 3;
  localparam int IRQ_GATE_CANCEL = 4;
  localparam int IRQ_BURST_MISSED = 5;
  localparam int IRQ_BURST_UNEXPECTED = 6;
  localparam int IRQ_HGRANT_OVERFLOW = 7;
  localparam int IRQ_DBA_OVERLOAD = 8;
  localparam int IRQ_N = 9;

  // FIFO DEPTHS
  localparam int GATE_FIFO_DEPTH = 4;
  localparam int REG_FIFO_DEPTH = 4;
  localparam int MSG_FIFO_DEPTH = 8;
  localparam int REPORT_FIFO_DEPTH = 8;
  localparam int DBA_REPORT_FIFO_DEPTH = 8;
  localparam int HGRANT_FIFO_DEPTH = 16;
  localparam int WIN_LIST_DEPTH = 512;
  localparam int US_OUT_FIFO_BEATS = 256;
  localparam int HOST_WAIT_MAX = 8;  // PREADY low cycles on a RAM window

endpackage
