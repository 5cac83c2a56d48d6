// Testbench addresses, DPI imports of the reference model and the seeded generator.
package bat_tb_pkg;

  // REGISTERS
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_CTRL = 16'h0004;
  localparam logic [15:0] A_STATUS = 16'h0008;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] A_LAST_LLID = 16'h0018;
  localparam logic [15:0] A_LOCAL_TIME = 16'h001C;
  localparam logic [15:0] A_OLT_MAC_LO = 16'h0020;
  localparam logic [15:0] A_OLT_MAC_HI = 16'h0024;
  localparam logic [15:0] A_LASER_ON = 16'h0030;
  localparam logic [15:0] A_LASER_OFF = 16'h0034;
  localparam logic [15:0] A_SYNC_TIME = 16'h0038;
  localparam logic [15:0] A_GUARD = 16'h003C;
  localparam logic [15:0] A_WIN_TOL = 16'h0040;
  localparam logic [15:0] A_BD_TOL = 16'h0044;
  localparam logic [15:0] A_GATE_LEAD = 16'h0048;
  localparam logic [15:0] A_DISC_PERIOD = 16'h004C;
  localparam logic [15:0] A_DISC_LEN = 16'h0050;
  localparam logic [15:0] A_ONU_TIMEOUT = 16'h0054;
  localparam logic [15:0] A_ACK_LEN = 16'h0058;
  localparam logic [15:0] A_RX_RESET_LEAD = 16'h005C;
  localparam logic [15:0] A_US_SEED_LO = 16'h0060;
  localparam logic [15:0] A_US_SEED_HI = 16'h0064;
  localparam logic [15:0] A_HGRANT = 16'h0070;
  localparam logic [15:0] A_HGRANT_STATUS = 16'h0074;
  localparam logic [15:0] A_DEREG = 16'h0078;
  localparam logic [15:0] A_DBA_CYCLE = 16'h0080;
  localparam logic [15:0] A_DBA_POLL = 16'h0084;
  localparam logic [15:0] A_DBA_STATUS = 16'h0088;
  localparam logic [15:0] A_DBA_PASSES = 16'h008C;
  localparam logic [15:0] A_DBA_RPT_DROP = 16'h0090;
  localparam logic [15:0] A_STATS_CMD = 16'h0094;
  localparam logic [15:0] A_STATS_STATUS = 16'h0098;
  localparam logic [15:0] A_LASER_ON_1G = 16'h00A0;
  localparam logic [15:0] A_LASER_OFF_1G = 16'h00A4;
  localparam logic [15:0] A_SYNC_TIME_1G = 16'h00A8;
  localparam logic [15:0] A_COUNT = 16'h0100;
  localparam logic [15:0] A_FEC_SYMBOLS = 16'h0180;
  localparam logic [15:0] A_US1G_CODE_ERR = 16'h0184;
  localparam logic [15:0] A_FEC1G_CW_CORR = 16'h0188;
  localparam logic [15:0] A_FEC1G_SYMBOLS = 16'h018C;
  localparam logic [15:0] A_FEC1G_CW_FAIL = 16'h0190;
  localparam logic [15:0] A_US1G_BUF_DROP = 16'h0194;
  localparam logic [15:0] A_REGISTERED = 16'h0200;
  localparam logic [15:0] A_ACTIVE = 16'h0220;
  localparam logic [15:0] A_LLID_CFG = 16'h1000;
  localparam logic [15:0] A_LLID_REPORT = 16'h1400;
  localparam logic [15:0] A_RTT = 16'h1800;
  localparam logic [15:0] A_ONU_MAC_LO = 16'h1C00;
  localparam logic [15:0] A_ONU_MAC_HI = 16'h2000;
  localparam logic [15:0] A_LAST_SEEN = 16'h2400;
  localparam logic [15:0] A_LLID_STATE = 16'h2800;
  localparam logic [15:0] A_MIB = 16'h4000;
  localparam logic [15:0] A_SNAP = 16'h0300;

  localparam int STATUS_SWEEP_BUSY = 0;
  localparam int STATUS_FEC_FATAL = 1;
  localparam int STATUS_DISC_HOLD = 2;
  localparam int STATUS_SCHED_BUSY = 3;
  localparam logic [31:0] ID_VALUE = 32'hBA70_0101;
  localparam int DBA_STATUS_OVERLOAD = 0;
  localparam int DBA_STATUS_BUSY = 1;

  localparam int COUNTERS = 32;
  typedef int unsigned counters_t[COUNTERS];

  localparam int LLID_FREE = 0;
  localparam int LLID_REGISTERING = 1;
  localparam int LLID_REGISTERED = 2;
  localparam int LLID_QUARANTINE = 3;
  localparam int LLID_STATE_1G = 2;  // bit of LLID_STATE
  localparam int LLID_STATE_FEC = 3;

  // CTRL fields
  localparam int CTRL_DISC_EN = 0;
  localparam int DISC_RATE_10G = 0;
  localparam int DISC_RATE_1G = 1;
  localparam int DISC_RATE_BOTH = 2;
  localparam int CTRL_FEC_1G = 3;

  // PER-LINK COUNTERS
  // Counter k of a link in the MIB window, the octet counts taking two words
  localparam int LINK_COUNTERS = 26;
  localparam int LINK_WORDS = 32;
  localparam int LINK_DS_FRAMES = 0;
  localparam int LINK_DS_OCTETS_LO = 1;
  localparam int LINK_DS_OCTETS_HI = 2;
  localparam int LINK_DS_UNREG_DROP = 3;
  localparam int LINK_DS_OVERSIZE = 4;
  localparam int LINK_DS_CLIENT_ERR = 5;
  localparam int LINK_DS_UNDERRUN = 6;
  localparam int LINK_DS_RESET_DISCARD = 7;
  localparam int LINK_US_FRAMES = 8;
  localparam int LINK_US_OCTETS_LO = 9;
  localparam int LINK_US_OCTETS_HI = 10;
  localparam int LINK_US_CRC8_DROP = 11;
  localparam int LINK_US_LLID_DROP = 12;
  localparam int LINK_US_FCS_DROP = 13;
  localparam int LINK_US_CODE_DROP = 14;
  localparam int LINK_US_FEC_MARKED = 15;
  localparam int LINK_US_OVERFLOW_DROP = 16;
  localparam int LINK_MPCP_REPORT = 17;
  localparam int LINK_MPCP_REG_REQ = 18;
  localparam int LINK_MPCP_REG_ACK = 19;
  localparam int LINK_MPCP_DROP = 20;
  localparam int LINK_GRANTS = 21;
  localparam int LINK_BURST_OK = 22;
  localparam int LINK_BURST_MISSED = 23;
  localparam int LINK_BURST_CUT = 24;
  localparam int LINK_BURST_DEREG = 25;

  // LINE
  localparam int CYCLE_LINE_BITS = 132;
  localparam int TQ_LINE_BITS = 165;
  localparam int LDS_TQ = 8;
  localparam int LDS_CYCLES = 10;
  localparam int DISC_SPAN_TQ = 12512;  // discovery window end past its grant
  localparam int ONU_LOOKAHEAD = 4 * CYCLE_LINE_BITS;
  localparam int LLID_BCAST = 16'h7FFF;
  localparam int TQ_UI = 20;  // 1.25 Gb/s unit intervals
  localparam int CYCLE_UI = 16;
  localparam int R1_PLAIN = 84;  // line bytes of a 64-byte MPCP frame at 1.25 Gb/s
  localparam int R1_FEC = 102;
  localparam int BURST_FRAMES_1G = 2100;  // client frames a 1G burst can carry
  localparam int MAX_ONUS = 130;  // two past the block's 128 for the deny cases of both rates
  localparam longint ONU_MAC_BASE = 64'h0000_0200_0010_0000;

  // Downstream frame flags from the model
  localparam int DF_PREAMBLE = 0;
  localparam int DF_CRC8 = 1;
  localparam int DF_FCS = 2;
  localparam int DF_ERROR = 3;
  localparam int DF_MPCP = 4;
  localparam int DF_SLOT = 5;

  // One grant of a unicast GATE and the burst that used it
  typedef struct {
    longint      gate_cycle;  // cycle the GATE's /S/ block was on the line
    int unsigned ts;
    int unsigned start;       // ONU time
    int          len;
    int          index;       // grant index in its GATE
    bit          ack;         // first GATE after the LLID's REGISTER
    bit          used;
    longint      bd_cycle;
    int          frames;
    longint      bytes;       // client frames with FCS
    longint      units;       // the same in REPORT units, 20 more per frame
    longint      report;      // REPORT of the burst, -1 without one
  } grant_log_t;

  // How a planned burst is placed on the line
  localparam int LAND_AS_SENT = 0;
  localparam int LAND_DELIMITER = 1;  // delimiter's first bit this far past its expected arrival
  localparam int LAND_END = 2;  // burst's last bit arrives this far past the window end plus WIN_TOL

  typedef struct {
    int     anchor;
    longint offset;         // line bits
    bit     drop_ebd;       // sent without its end delimiter
    int     errors;         // symbol errors in its last codeword
    int     ebd_errors;     // bit errors in its end delimiter
    bit     ebd_sync;       // one of them in the delimiter's sync header
    int     header_errors;  // bit errors in the sync headers of its last four parity blocks
  } burst_plan_t;

  // A planned burst as it was placed, in OLT line bits
  typedef struct {
    int     llid;
    longint expected_bd;  // expected delimiter arrival of the window
    longint close;        // window end plus WIN_TOL
    longint bd_bit;       // delimiter's first bit
    longint last_parity;  // first bit of the last parity block
    longint end_bit;      // just past the burst's last bit
  } landing_t;

  // A discovery GATE
  typedef struct {
    int unsigned ts;
    int unsigned start;
    int          len;
    bit [7:0]    flags;
    int          sync_time;
  } disc_log_t;

  // REFERENCE MODEL
  import "DPI-C" function void bm_dpi_init(input longint seed);
  import "DPI-C" function int bm_dpi_selftest(input string cases_dir, input string generated_dir);
  import "DPI-C" function int bm_dpi_frame_new(input int len, input longint seed);
  import "DPI-C" function int bm_dpi_frame_len(input int id);
  import "DPI-C" function void bm_dpi_frame_poke(input int id, input int offset, input int value);
  import "DPI-C" function int bm_dpi_frame_load(input string path, input int max, output int first);
  import "DPI-C" function void bm_dpi_frame_beat(
    input int id, input int beat, output bit [127:0] data, output bit [15:0] keep, output bit last);
  import "DPI-C" function void bm_dpi_rx_clear();
  import "DPI-C" function int bm_dpi_rx_beat(input bit [127:0] data, input bit [15:0] keep);
  import "DPI-C" function int bm_dpi_rx_len();
  import "DPI-C" function int bm_dpi_rx_match(input int id);
  import "DPI-C" function int bm_dpi_rx_id();
  import "DPI-C" function void bm_dpi_ds_reset();
  import "DPI-C" function void bm_dpi_ds_push(input longint cycle, input bit [131:0] word);
  import "DPI-C" function int bm_dpi_ds_pop(
    output longint s_bit, output longint end_block, output int llid, output int len, output int flags,
    output int place);
  import "DPI-C" function int bm_dpi_ds_match(input int id, input int strict);
  import "DPI-C" function int bm_dpi_ds_id();
  import "DPI-C" function void bm_dpi_ds_mpcp(output bit [479:0] frame);
  import "DPI-C" function longint bm_dpi_ds_stat(input int which);
  import "DPI-C" function int bm_dpi_onu_add(
    input longint mac, input int links, input int laser_on, input int laser_off, input int sync_time,
    input int timeout, input int disc_permille, input int pending_max, input longint seed);
  import "DPI-C" function void bm_dpi_onu_timing(
    input int onu, input int laser_on, input int laser_off, input int sync_time, input int timeout,
    input int disc_permille, input int pending_max, input longint seed);
  import "DPI-C" function void bm_dpi_onu_rx(input int onu, input longint t, input int llid, input bit [479:0] frame);
  import "DPI-C" function longint bm_dpi_onu_due(input int onu);
  import "DPI-C" function int bm_dpi_onu_fire(input int onu, input longint t, output longint start);
  import "DPI-C" function int bm_dpi_onu_enqueue(input int onu, input int link, input int frame_id);
  import "DPI-C" function int bm_dpi_onu_link_state(input int onu, input int link);
  import "DPI-C" function int bm_dpi_onu_link_llid(input int onu, input int link);
  import "DPI-C" function longint bm_dpi_onu_link_mac(input int onu, input int link);
  import "DPI-C" function int bm_dpi_onu_link_queue(input int onu, input int link);
  import "DPI-C" function int bm_dpi_onu_count(input int onu, input int what);
  import "DPI-C" function void bm_dpi_onu_dereg(input int onu, input int link);
  import "DPI-C" function void bm_dpi_onu_wrong_llid(input int onu, input int link, input int count);
  import "DPI-C" function void bm_dpi_onu_overrun(input int onu, input int tq);
  import "DPI-C" function void bm_dpi_onu_fire_early(input int onu, input longint bits);
  import "DPI-C" function void bm_dpi_onu_report_last(input int onu, input int on);
  import "DPI-C" function int bm_dpi_onu_clock(input int onu, input longint t, output int tq, output int bits);
  import "DPI-C" function int bm_dpi_burst_info(input int id, input int what);
  import "DPI-C" function longint bm_dpi_burst_long(input int id, input int what);
  import "DPI-C" function int bm_dpi_burst_frame(input int id, input int index);
  import "DPI-C" function int bm_dpi_burst_frame_wrong_llid(input int id, input int index);
  import "DPI-C" function void bm_dpi_burst_corrupt(input int id, input longint bit_index);
  import "DPI-C" function void bm_dpi_burst_drop_ebd(input int id);
  import "DPI-C" function int bm_dpi_burst_block_set(input int id, input int index, input int sh, input longint pl);
  import "DPI-C" function longint bm_dpi_burst_block(input int id, input int index, output int sh);
  import "DPI-C" function int bm_dpi_block_kinds(input int sh, input longint pl);
  import "DPI-C" function int bm_dpi_us_place(input int id, input longint t);
  import "DPI-C" function void bm_dpi_us_word(input longint cycle, output bit [131:0] word, output bit sd);
  import "DPI-C" function void bm_dpi_us_retire(input longint cycle);
  import "DPI-C" function int bm_dpi_report_grant_tq(input int bytes, input int laser_on, input int sync_time);
  import "DPI-C" function int bm_dpi_fec_overhead(input int phase, input int blocks);
  import "DPI-C" function real bm_dpi_ds_bound_cycles(input longint frame_bytes, input longint frames);
  import "DPI-C" function int bm_dpi_8b10b_encode(input int value, input int control, inout int rd);
  import "DPI-C" function int bm_dpi_8b10b_decode(
    input int group, inout int rd, output int control, output int violation, output int disparity_error);
  import "DPI-C" function int bm_dpi_rs1g_encode(input int len, input bit [1911:0] data, output bit [127:0] parity);
  import "DPI-C" function int bm_dpi_onu_add_1g(
    input longint mac, input int links, input int laser_on, input int laser_off, input int sync_time,
    input int timeout, input int disc_permille, input int pending_max, input int fec_capable);
  import "DPI-C" function int bm_dpi_onu_rate_1g(input int onu);
  import "DPI-C" function int bm_dpi_onu_link_fec(input int onu, input int link);
  import "DPI-C" function int bm_dpi_burst1g_frame(input int id, input int index, input int what);
  import "DPI-C" function int bm_dpi_burst1g_fault(input int id, input int pos, input int kind, input int value);
  import "DPI-C" function int bm_dpi_burst1g_symbol(input int id, input int pos);
  import "DPI-C" function int bm_dpi_burst1g_bit_errors(input int id, input int from, input real ratio,
                                                        input longint seed);
  import "DPI-C" function int bm_dpi_line1g_groups(input int len, input int fec);
  import "DPI-C" function void bm_dpi_us1g_word(input longint cycle, output bit [15:0] word, output bit sd);
  import "DPI-C" function longint bm_dpi_us1g_slot(input int id, input longint n);
  import "DPI-C" function int bm_dpi_rs1g_decode(
    input int len, input bit [2039:0] received, output bit [2039:0] corrected);

  // ONU model counters
  localparam int ONU_DISC_SENT = 0;
  localparam int ONU_REG_RX = 1;
  localparam int ONU_DENY_RX = 2;
  localparam int ONU_DEREG_RX = 3;
  localparam int ONU_ACK_SENT = 4;
  localparam int ONU_REPORT_SENT = 5;
  localparam int ONU_GRANT_DROP = 6;
  localparam int ONU_GRANT_LATE = 7;
  localparam int ONU_TIMEOUT = 8;
  localparam int ONU_GATE_RX = 9;
  localparam int ONU_BAD_GATE = 10;

  // Upstream faults the fiber model puts into a burst
  localparam int FAULT_NONE = 0;
  localparam int FAULT_FEC_FAIL = 1;  // a codeword past correction, errors in its parity
  localparam int FAULT_CRC8 = 2;  // the same with a frame's CRC-8 byte hit
  localparam int FAULT_FCS = 3;  // the same with a bit of a frame's data hit
  localparam int FAULT_CUT = 4;  // end delimiter damaged, so the burst is cut at its window end
  localparam int FAULT_CORRECTABLE = 5;  // up to 16 symbol errors in one codeword
  localparam int FAULT_KINDS = 6;

  // Faults of a 1G burst, each in one client frame unless noted
  localparam int F1G_NONE = 0;
  localparam int F1G_VIOLATION = 1;  // a code violation in the frame's data
  localparam int F1G_DISPARITY = 2;  // a disparity error in the frame's data
  localparam int F1G_CRC8 = 3;  // the CRC-8 byte sent wrong, FEC parity over it
  localparam int F1G_FCS = 4;  // a data byte sent wrong, FEC parity over it
  localparam int F1G_SYMBOLS = 5;  // up to 8 data symbols of an FEC block hit
  localparam int F1G_FAIL = 6;  // 9 parity symbols of an FEC block hit
  localparam int F1G_K28_5 = 7;  // a K28.5 at an even position inside a plain frame
  localparam int F1G_KINDS = 8;  // end of the kinds that random faults draw from
  localparam int F1G_V_DATA = 8;  // a /V/ in place of a byte from DA to the one before the last
  localparam int F1G_V_PREAMBLE = 9;  // a /V/ in place of preamble byte 5, 6 or 7
  localparam int F1G_V_START = 10;  // a /V/ in place of preamble byte 1 to 4, so the start is lost
  localparam int F1G_V_LAST = 11;  // a /V/ in place of the last FCS byte
  localparam int F1G_V_REPORT = 12;  // a /V/ in place of a byte of the burst's REPORT
  localparam int F1G_PARITY_VIOLATION = 13;  // a code violation in an FEC parity byte
  localparam int F1G_PARITY_DISPARITY = 14;  // a disparity error in an FEC parity byte
  localparam int F1G_SPECIAL = 15;  // /S/, /SF/ or /R/ in place of a byte of a plain frame
  localparam int F1G_COMMA_ODD = 16;  // a K28.5 at an odd position in place of a byte
  localparam int F1G_COMMA_EVEN = 17;  // a K28.5 at an even position in place of a byte of an FEC frame
  localparam int F1G_CASES = 18;

  // Blocks that a 10G ONU sends inside a frame, with FEC parity over them
  localparam int BLK_NONE = 0;
  localparam int BLK_ERROR_DATA = 1;  // all /E/ in place of a data block
  localparam int BLK_RESERVED_DATA = 2;  // all-control with a reserved code in place of a data block
  localparam int BLK_TYPE_DATA = 3;  // control block of an undefined type in place of a data block
  localparam int BLK_ERROR_LAST = 4;  // all /E/ in place of the terminate block
  localparam int BLK_TYPE_LAST = 5;  // undefined type in place of the terminate block
  localparam int BLK_ERROR_REPORT = 6;  // all /E/ in place of a data block of the REPORT
  localparam int BLK_TERM_CODES = 7;  // random bits after the /T/ of a terminate block in lane 0
  localparam int BLK_START_RUN = 8;  // /S/ blocks in place of a frame's blocks between its /S/ and terminate blocks
  localparam int BLK_START_DATA = 9;  // an /S/ block in place of every second block of a frame
  localparam int BLK_START_ERROR = 10;  // all-/E/ and /S/ blocks in turn in place of a frame's blocks
  localparam int BLK_START_END = 11;  // /S/ blocks in place of every later block of the burst's last frame
  localparam int BLK_KINDS = 12;

  // Characters of a block, as bm_dpi_block_kinds gives them
  localparam int CH_DATA = 0;
  localparam int CH_IDLE = 1;
  localparam int CH_START = 2;
  localparam int CH_TERM = 3;
  localparam int CH_ERROR = 4;

  // MPCP opcodes
  localparam int OPC_REPORT = 3;
  localparam int OPC_REG_REQ = 4;
  localparam int OPC_REG_ACK = 6;

  // Burst fields
  localparam int BI_ONU = 0;
  localparam int BI_LINK = 1;
  localparam int BI_DISC = 2;
  localparam int BI_LLID = 3;
  localparam int BI_TS = 4;
  localparam int BI_FRAMES = 5;
  localparam int BI_BLOCKS = 6;
  localparam int BI_MPCP = 7;
  localparam int BI_GRANT_TQ = 8;
  localparam int BI_GRANT_START = 9;
  localparam int BI_MPCP_FIRST = 10;
  localparam int BI_REPORT = 11;
  localparam int BI_MPCP_SECOND = 12;
  localparam int BI_RATE_1G = 13;
  localparam int BI_FEC = 14;
  localparam int BI_FRAMES_1G = 15;  // MPCP and client frames of a 1G burst
  localparam int BI_LINE_BYTES = 16;
  localparam int BI_MPCP_THIRD = 17;
  localparam int BF_START = 0;  // of bm_dpi_burst1g_frame
  localparam int BF_LEN = 1;
  localparam int BF_FEC = 2;
  localparam int BF_TS = 3;
  localparam int BL_UI = 4;

  // Code-group faults of the 1G burst builder
  localparam int G1_VIOLATION = 1;
  localparam int G1_DISPARITY = 2;
  localparam int G1_SPECIAL = 3;
  localparam int G1_BYTE = 4;
  localparam int G1_LINE = 5;
  localparam int BL_ONU_START = 0;
  localparam int BL_BD_OFFSET = 1;
  localparam int BL_BITS = 2;

  // SEEDED GENERATOR
  // Every draw comes from this splitmix64 because randomize() is slow in Verilator.
  class rng_c;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function longint unsigned next();
      longint unsigned z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    // Uniform in lo..hi
    function int range(int lo, int hi);
      longint unsigned span;
      if (hi <= lo) return lo;
      span = hi - lo + 1;
      return lo + int'(next() % span);
    endfunction

    function bit chance(int permille);
      return range(0, 999) < permille;
    endfunction
  endclass

endpackage
