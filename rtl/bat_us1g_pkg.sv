// Types and line code of the 1.25 Gb/s upstream path.
package bat_us1g_pkg;

  import bat_pkg::*;

  localparam int UI_PER_WORD = 16;
  localparam int UI_PER_FIFTH = 4;
  localparam int UI_PER_TQ = 20;
  localparam int CG_W = 10;  // code-group, bit a in [0], sent first
  localparam int CG_PER_CYCLE = 2;
  localparam int START_UI = 50;  // start code-group and preamble bytes 1 to 4
  localparam int START_TOL = 3;  // bit errors within which a start is found
  localparam int END_TOL = 1;  // bit errors within which /T/ /R/ ends an FEC frame's data
  localparam int STRIKES_LOST = 4;
  localparam int GOOD_RUN = 4;  // valid code-groups that take one strike away
  localparam int ORPHAN_RUN = 16;
  localparam int FEC_BLOCK = 239;  // data bytes of a full RS(255,239) block
  localparam int FEC_PARITY_BYTES = 16;
  localparam int FRAME_CAP = FRAME_MAX + PREAMBLE_BYTES;  // bytes from preamble byte 1 that end a frame
  localparam int FRAME_BYTES_MIN = FRAME_MIN + PREAMBLE_BYTES - 1;
  localparam int COUNT1G_W = 11;

  typedef logic [1:0] ui_t;

  // Arrival at the 1G pins
  typedef struct packed {
    tq_t    tq;
    fifth_t fifth;
    ui_t    ui;
  } ltime1g_t;

  // SPECIAL CODE-GROUPS
  // Bytes of the six special code-groups, decoded with the K flag
  localparam logic [7:0] K28_5 = 8'hBC;
  localparam logic [7:0] K27_7 = 8'hFB;  // /S/
  localparam logic [7:0] K28_2 = 8'h5C;  // /SF/
  localparam logic [7:0] K29_7 = 8'hFD;  // /T/
  localparam logic [7:0] K23_7 = 8'hF7;  // /R/
  localparam logic [7:0] K30_7 = 8'hFE;  // /V/

  typedef enum logic [2:0] {
    CG_DATA    = 3'd0,
    CG_COMMA   = 3'd1,  // K28.5
    CG_START   = 3'd2,
    CG_FSTART  = 3'd3,
    CG_TERM    = 3'd4,
    CG_EXTEND  = 3'd5,
    CG_ERRPROP = 3'd6,
    CG_INVALID = 3'd7
  } cg_kind_e;

  // STAGES OF BAT_US1G_PCS
  localparam int REL_W = 6;  // first UI of a code-group from bit 0 of a word
  localparam int OFF_W = 5;  // whole TQ from the output cycle's localTime, clamped
  localparam int DIST_W = 3;  // bit errors against a start code-group, held at 4
  localparam int TERM_DIST_W = 2;  // bit errors against /T/ or /R/, held at 2

  typedef logic signed [REL_W-1:0] rel_t;
  typedef logic signed [OFF_W-1:0] off_t;

  // One code-group taken by the gearbox
  typedef struct packed {
    logic            valid;
    logic [CG_W-1:0] raw;
    logic            even;   // even position from the burst start
    logic            burst;  // toggles with each lock
    rel_t            rel;
  } us1g_cg_t;

  // Per-word markers that travel with the code-groups
  typedef struct packed {
    logic       start;      // a burst starts with this word
    logic       rd;         // running disparity at that start
    logic       finish;     // the burst ends before this word
    logic [1:0] count;      // code-groups taken from this word
    logic       sd_rise;    // first examined word with signal detect high
    logic       sd_fall;    // first word with signal detect low after it
    time_t      word_time;  // localTime of bit 0
  } us1g_word_t;

  // One code-group looked up in both columns
  typedef struct packed {
    logic                   valid;
    logic                   even;
    logic                   burst;
    rel_t                   rel;
    logic                   ok_n;      // valid at negative running disparity
    logic                   ok_p;      // valid at positive running disparity
    logic                   special;
    logic [7:0]             value;     // table byte, the same in both columns
    logic                   rd_n;      // running disparity after it, entered negative
    logic                   rd_p;      // entered positive
    logic                   comma;     // K28.5 in either column
    logic [DIST_W-1:0]      d_start;   // against /S/ in the negative column
    logic [DIST_W-1:0]      d_fstart;
    logic [DIST_W-1:0]      d_d212;
    logic [DIST_W-1:0]      d_d216;
    logic [TERM_DIST_W-1:0] d_term_n;
    logic [TERM_DIST_W-1:0] d_term_p;
    logic [TERM_DIST_W-1:0] d_ext_n;
    logic [TERM_DIST_W-1:0] d_ext_p;
  } us1g_dec_t;

  typedef enum logic [1:0] {
    ITEM_BYTE    = 2'd0,
    ITEM_CARRIER = 2'd1,  // zero byte that carries last
    ITEM_ORPHAN  = 2'd2
  } item_kind_e;

  // One output byte before the window checks
  typedef struct packed {
    logic       valid;
    item_kind_e kind;
    logic [7:0] data;
    logic       first;
    logic       data_last;
    logic       parity;
    logic       last;
    logic       bad;
    logic       invalid;    // counts in US1G_CODE_ERR
    logic       coll_self;  // a collision of the code-group itself
    logic       coll_end;   // a collision of the code-group that ends the frame
    off_t       own;        // TQ of its first UI, rounded up
    off_t       next;       // the same for the code-group that must follow within the limit
  } us1g_item_t;

  // One output cycle before the window checks
  typedef struct packed {
    us1g_item_t [1:0] item;
    logic             new_burst;
    ltime1g_t         start;      // the frame's start, with a first byte
    off_t             start_lo;   // its TQ rounded down
    off_t             start_hi;   // rounded up
    logic             fec;
  } us1g_pcs_out_t;

  // Reports that leave one cycle ahead of the bytes
  typedef struct packed {
    logic  burst_end;
    time_t end_time;
    logic  sd_fall;    // signal detect fell with no start found since it rose
    off_t  fall_lo;
    off_t  fall_hi;
  } us1g_early_t;

  // WINDOWS AND EVENTS
  // One armed 1G window, from bat_us_sync
  typedef struct packed {
    logic       valid;
    logic [1:0] id;
    llid_t      llid;
    logic       disc;
    logic       cancelled;
    tq_t        acc_lo;     // earliest first start accepted, whole TQ
    tq_t        acc_hi;     // latest first start accepted, on the TQ boundary
    tq_t        close;      // window end plus tolerance
    logic       closed;     // kept after the close for the last decisions
    logic       active;     // its LLID is REGISTERING or REGISTERED
  } us1g_arm_t;

  // Burst reports of bat_us1g_pcs, one-cycle pulses
  typedef struct packed {
    logic       accept;
    logic       unexpected;
    logic       dereg;
    logic       cut;
    logic       collision;
    logic       burst_end;
    logic [1:0] id;          // slot of accept, dereg and cut
    llid_t      llid;        // window of accept, dereg and cut
    ltime1g_t   arrival;     // first start of an accepted burst
    time_t      end_time;    // end cycle of an accepted burst
  } us1g_pcs_evt_t;

  // One frame byte
  typedef struct packed {
    logic       valid;
    logic [7:0] data;
    logic       first;      // preamble byte 1
    logic       data_last;  // last FCS byte
    logic       parity;
    logic       last;
    logic       bad;        // with last
  } us1g_byte_t;

  // Context that travels with each frame
  typedef struct packed {
    llid_t    llid;
    logic     disc;
    ltime1g_t start;
    logic     fec;
  } us1g_ctx_t;

  // 8B/10B
  // Sub-blocks are written abcdei and fghj with a first, as in the standard,
  // and turned into line order when a code-group is assembled.
  function automatic logic [5:0] six_minus(input logic [4:0] x);
    logic [5:0] table_6b[32];
    table_6b = '{
        6'b100111,
        6'b011101,
        6'b101101,
        6'b110001,
        6'b110101,
        6'b101001,
        6'b011001,
        6'b111000,
        6'b111001,
        6'b100101,
        6'b010101,
        6'b110100,
        6'b001101,
        6'b101100,
        6'b011100,
        6'b010111,
        6'b011011,
        6'b100011,
        6'b010011,
        6'b110010,
        6'b001011,
        6'b101010,
        6'b011010,
        6'b111010,
        6'b110011,
        6'b100110,
        6'b010110,
        6'b110110,
        6'b001110,
        6'b101110,
        6'b011110,
        6'b101011
    };
    return table_6b[x];
  endfunction

  function automatic logic [3:0] four_minus(input logic [2:0] y, input logic control);
    logic [3:0] data_4b[8];
    logic [3:0] control_4b[8];
    data_4b = '{4'b1011, 4'b1001, 4'b0101, 4'b1100, 4'b1101, 4'b1010, 4'b0110, 4'b1110};
    control_4b = '{4'b1011, 4'b0110, 4'b1010, 4'b1100, 4'b1101, 4'b0101, 4'b1001, 4'b0111};
    return control ? control_4b[y] : data_4b[y];
  endfunction

  function automatic int ones(input logic [5:0] bits, input int width);
    int count;
    count = 0;
    for (int i = 0; i < width; i++) count += int'(bits[i]);
    return count;
  endfunction

  // Running disparity after a sub-block given a first, 1 for positive.
  // 000111 and 0011 end positive and 111000 and 1100 end negative.
  function automatic logic sub_rd(input logic [5:0] bits, input int width, input logic rd);
    int balance;
    balance = 2 * ones(bits, width) - width;
    if (balance > 0) return 1'b1;
    if (balance < 0) return 1'b0;
    if (width == 6 && bits == 6'b000111) return 1'b1;
    if (width == 6 && bits == 6'b111000) return 1'b0;
    if (width == 4 && bits[3:0] == 4'b0011) return 1'b1;
    if (width == 4 && bits[3:0] == 4'b1100) return 1'b0;
    return rd;
  endfunction

  // Running disparity after a received code-group in line order
  function automatic logic cg_rd(input logic [CG_W-1:0] cg, input logic rd);
    logic [5:0] six;
    logic [3:0] four;
    for (int i = 0; i < 6; i++) six[5-i] = cg[i];
    for (int i = 0; i < 4; i++) four[3-i] = cg[6+i];
    return sub_rd({2'b00, four}, 4, sub_rd(six, 6, rd));
  endfunction

  // CONSTANT TABLES
  // Worked out at elaboration. These functions never run in simulation, so
  // they are left out of line coverage.
  /* verilator coverage_off */

  // Code-group of a byte in line order, for the column rd
  function automatic logic [CG_W-1:0] cg_encode(input logic [7:0] byte_value, input logic control,
                                                input logic rd);
    logic [     4:0] x;
    logic [     2:0] y;
    logic [     5:0] six;
    logic [     3:0] four;
    logic            running;
    logic            alternate;
    logic [CG_W-1:0] cg;
    x = byte_value[4:0];
    y = byte_value[7:5];
    running = rd;

    six = (control && x == 5'd28) ? 6'b001111 : six_minus(x);
    if (running && (ones(six, 6) != 3 || six == 6'b111000)) six = ~six;
    running = sub_rd(six, 6, running);

    // The alternate D.x.7 avoids a run of five equal bits across e, i and f
    alternate = !control && y == 3'd7 && ((!running && (x == 5'd17 || x == 5'd18 || x == 5'd20))
        || (running && (x == 5'd11 || x == 5'd13 || x == 5'd14)));
    four = alternate ? 4'b0111 : four_minus(y, control);
    if (running && (control || ones({2'b00, four}, 4) != 2 || four == 4'b1100)) four = ~four;

    for (int i = 0; i < 6; i++) cg[i] = six[5-i];
    for (int i = 0; i < 4; i++) cg[6+i] = four[3-i];
    return cg;
  endfunction

  // Decoder table entry: [10] valid at negative running disparity, [9] at
  // positive, [8] special, [7:0] byte
  localparam int DEC_W = 11;

  function automatic logic [1023:0][DEC_W-1:0] cg_decode_table();
    logic [1023:0][DEC_W-1:0] entry;
    logic [7:0] specials[6];
    logic [CG_W-1:0] cg;
    specials = '{K28_5, K27_7, K28_2, K29_7, K23_7, K30_7};
    for (int i = 0; i < 1024; i++) entry[i] = '0;
    for (int column = 0; column < 2; column++) begin
      for (int value = 0; value < 256; value++) begin
        cg = cg_encode(8'(value), 1'b0, column[0]);
        entry[cg][7:0] = 8'(value);
        entry[cg][10-column] = 1'b1;
      end
      for (int k = 0; k < 6; k++) begin
        cg = cg_encode(specials[k], 1'b1, column[0]);
        entry[cg][8:0] = {1'b1, specials[k]};
        entry[cg][10-column] = 1'b1;
      end
    end
    return entry;
  endfunction

  // Start patterns: the start code-group at negative running disparity and
  // preamble bytes 1 to 4 (D21.2 D21.6 D21.2 D21.2), all balanced
  function automatic logic [START_UI-1:0] start_pattern(input logic fec);
    return {
      cg_encode(8'h55, 1'b0, 1'b0),
      cg_encode(8'h55, 1'b0, 1'b0),
      cg_encode(8'hD5, 1'b0, 1'b0),
      cg_encode(8'h55, 1'b0, 1'b0),
      cg_encode(fec ? K28_2 : K27_7, 1'b1, 1'b0)
    };
  endfunction

  // /T/ /R/ from negative running disparity; the other column is its complement
  function automatic logic [2*CG_W-1:0] term_pattern();
    return {cg_encode(K23_7, 1'b1, 1'b0), cg_encode(K29_7, 1'b1, 1'b0)};
  endfunction
  /* verilator coverage_on */

  // PORTS OF BAT_US1G_FEC
  // Frame bytes after correction
  typedef struct packed {
    logic       valid;
    logic [7:0] data;
    logic       first;  // preamble byte 1
    logic       last;   // last FCS byte
    logic       bad;    // a codeword of the frame failed, with last
  } us1g_fec_byte_t;

  // Frame dropped for a PCS error
  typedef struct packed {
    logic  valid;
    llid_t llid;
    logic  disc;
  } us1g_drop_t;

  // Port event pulses, indexed by the names below
  typedef logic [2:0] us1g_fec_evt_t;

  localparam int EV_FEC1G_CW_CORR = 0;
  localparam int EV_FEC1G_CW_FAIL = 1;
  localparam int EV_US1G_BUF_DROP = 2;

  // BAT_US1G_MAC OUTPUTS
  // Outcome of every frame that reaches the MAC
  typedef enum logic [2:0] {
    OUT1G_CLIENT    = 3'd0,  // committed to the output FIFO
    OUT1G_MPCP      = 3'd1,  // passed on as a message
    OUT1G_CRC8      = 3'd2,
    OUT1G_LLID      = 3'd3,
    OUT1G_FCS       = 3'd4,
    OUT1G_MPCP_DROP = 3'd5,  // unknown opcode or decoder mark
    OUT1G_OVERFLOW  = 3'd6
  } us1g_reason_e;

  typedef struct packed {
    logic         valid;
    us1g_reason_e reason;
    llid_t        llid;    // window's LLID
    logic         disc;    // discovery window, so of no link
    logic         marked;  // a codeword of the frame failed
  } us1g_out_t;

  // One beat of the MAC's output FIFO
  typedef struct packed {
    logic [AXIS_W-1:0]      data;  // byte 0 in [7:0]
    logic [AXIS_KEEP_W-1:0] keep;
    logic                   last;
    llid_t                  link;
    logic                   disc;
    logic                   err;   // with last, delivered with TUSER error
  } us1g_beat_t;

endpackage
