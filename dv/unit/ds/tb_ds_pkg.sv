package tb_ds_pkg;
  import bat_pkg::*;

  localparam int SWEEP_CYCLES = 256;
  localparam int FEC_BUF_HIGH_WATER = 48;
  localparam int MIN_GAP_BYTES = 9;
  localparam int MAX_GAP_BYTES = 15;
  localparam int AVG_GAP_BYTES = 12;
  localparam int MPCP_BYTES = 60;  // without FCS
  localparam int CLIENT_MIN_BYTES = 60;
  localparam int CLIENT_MAX_BYTES = FRAME_MAX - 4;
  localparam int RS_MESSAGE_BITS = CW_DATA * FEC_BLK_W;

  // First line block of the codeword stream after a reset
  localparam int FIRST_CW_BLOCK = SLOTS * (SWEEP_CYCLES + L_DS_CYCLES);

  // Frame flags from the line receiver
  localparam int LF_PREAMBLE = 0;
  localparam int LF_CRC8 = 1;
  localparam int LF_FCS = 2;
  localparam int LF_ERROR = 3;
  localparam int LF_MPCP = 4;
  localparam int LF_SLOT = 5;

  typedef enum int {
    EXPECT_PASS,
    EXPECT_DROP,
    EXPECT_OVERSIZE,
    EXPECT_CLIENT_ERR,
    EXPECT_UNDERRUN,
    EXPECT_DISCARD
  } outcome_e;

  typedef enum int {
    GATE_SENT,
    GATE_CANCEL,
    GATE_EITHER
  } gate_outcome_e;

  // One client frame as the testbench will offer it
  typedef struct {
    int         id;
    int         len;
    int         crc;              // zlib CRC-32 of the padded frame, -1 when unknown
    bit         crc_known;
    logic [7:0] link;
    bit         bcast;
    bit         err_last;         // TUSER error on the last beat
    bit         err_middle;       // TUSER error on a middle beat only
    bit         link_change;      // other link index after the first beat
    int         underrun_beat;    // -1 for none
    int         underrun_cycles;
    longint     not_before;       // tick of the first beat
    int         idle_cycles;      // TVALID low before the first beat
    outcome_e   outcome;
    bit         adaptive;         // TLAST placed once the /S/ position is known
    int         base_id;
    int         start_index;      // count of /S/ blocks at the MAC before this frame's own
    int         end_offset;       // bytes past the codeword boundary
    int         end_pos;          // expected data position of the last FCS byte
    int         end_byte;
  } client_plan_t;

  typedef struct {
    gate_desc_t    desc;
    int            offset[GATE_GRANTS_MAX];  // start less localTime when offered, TQ
    longint        not_before;
    gate_outcome_e outcome;
    int            after_reg;                // REGISTER offered in the same cycle, -1 for none
  } gate_plan_t;

  typedef struct {
    reg_desc_t desc;
    longint    not_before;
  } reg_plan_t;

  // REFERENCE MODEL
  import "DPI-C" function void ds_model_init(input longint seed);
  import "DPI-C" function int ds_model_frame_load(
    input string path,
    input int max,
    output int first
  );
  import "DPI-C" function int ds_model_frame_len(input int id);
  import "DPI-C" function int ds_model_frame_prefix(
    input int id,
    input int len
  );
  import "DPI-C" function void ds_model_frame_beat(
    input int id,
    input int beat,
    output bit [127:0] data,
    output bit [15:0] keep,
    output bit last
  );
  import "DPI-C" function void ds_model_line_reset();
  import "DPI-C" function void ds_model_line_push(
    input longint cycle,
    input bit [131:0] word
  );
  import "DPI-C" function int ds_model_line_pop(
    output longint s_bit,
    output longint end_block,
    output int llid,
    output int len,
    output int flags,
    output int place
  );
  import "DPI-C" function int ds_model_line_match(input int id);
  import "DPI-C" function int ds_model_line_prefix(input int id);
  import "DPI-C" function void ds_model_line_head(output bit [479:0] frame);
  import "DPI-C" function int ds_model_line_crc32();
  import "DPI-C" function longint ds_model_line_stat(input int which);
  import "DPI-C" function void ds_model_mirror_reset();
  import "DPI-C" function int ds_model_mirror_block(input int all_idle);
  import "DPI-C" function int ds_model_mirror_phase();
  import "DPI-C" function int ds_model_mirror_deficit();
  import "DPI-C" function real ds_model_bound_cycles(
    input longint frame_bytes,
    input longint frames
  );
  import "DPI-C" function int ds_model_fec_overhead(
    input int phase,
    input int blocks
  );
  import "DPI-C" function int ds_model_crc8(input int llid);

  // Line receiver statistics
  localparam int LS_CODEWORDS = 1;
  localparam int LS_CORRECTED = 2;
  localparam int LS_FAILED = 3;
  localparam int LS_SYNC_LOSSES = 4;
  localparam int LS_FRAMES = 6;

  // TIME
  // localTime of cycle n after the release of i_rst_n
  function automatic time_t local_time(longint n);
    longint fifths = 4 * n;
    time_t  t;
    t.tq    = tq_t'(fifths / 5);
    t.fifth = fifth_t'(fifths % 5);
    return t;
  endfunction

  // Timestamp of an /S/ block leaving the MAC in cycle n: nearest TQ, half a
  // TQ and above rounding up, which in fifths is fifths 3 and 4
  function automatic tq_t timestamp_of(longint n);
    return tq_t'((4 * n + 2) / 5);
  endfunction

  function automatic int signed tq_after(tq_t a, tq_t b);
    return $signed(a - b);
  endfunction

  // XGMII
  function automatic logic [7:0] xgmii_byte(xgmii_blk_t blk, int lane);
    return blk.data[8*lane+:8];
  endfunction

  function automatic bit xgmii_is(xgmii_blk_t blk, int lane, logic [7:0] code);
    return blk.ctrl[lane] && blk.data[8*lane+:8] == code;
  endfunction

  function automatic bit xgmii_all_idle(xgmii_blk_t blk);
    for (int lane = 0; lane < 8; lane++) if (!xgmii_is(blk, lane, XC_IDLE)) return 1'b0;
    return 1'b1;
  endfunction

  // MPCP FRAMES
  // Byte i of a frame in bits [8i+7:8i], as the line receiver returns it
  typedef logic [8*MPCP_BYTES-1:0] frame_bytes_t;

  function automatic frame_bytes_t put_field(frame_bytes_t frame, int offset, logic [47:0] value,
                                             int bytes);
    for (int i = 0; i < bytes; i++) frame[8*(offset+i)+:8] = value[8*(bytes-1-i)+:8];
    return frame;
  endfunction

  function automatic frame_bytes_t mpcp_header(logic [47:0] da, logic [47:0] sa,
                                               logic [15:0] opcode, tq_t ts);
    frame_bytes_t frame = '0;
    frame = put_field(frame, 0, da, 6);
    frame = put_field(frame, 6, sa, 6);
    frame = put_field(frame, 12, 48'(ETHERTYPE_MPCP), 2);
    frame = put_field(frame, 14, 48'(opcode), 2);
    frame = put_field(frame, 16, 48'(ts), 4);
    return frame;
  endfunction

  function automatic frame_bytes_t gate_frame(gate_desc_t desc, cfg_t cfg, tq_t ts);
    frame_bytes_t frame = mpcp_header(MPCP_DA, cfg.olt_mac, OPC_GATE, ts);
    int offset = 21;
    frame[8*20+:8] = {4'b0, desc.disc, desc.count};
    for (int g = 0; g < int'(desc.count); g++) begin
      frame = put_field(frame, offset, 48'(desc.grants[g].start), 4);
      frame = put_field(frame, offset + 4, 48'(desc.grants[g].len), 2);
      offset += 6;
    end
    if (desc.disc) frame = put_field(frame, offset, 48'(cfg.sync_time), 2);
    return frame;
  endfunction

  function automatic frame_bytes_t register_frame(reg_desc_t desc, cfg_t cfg, tq_t ts);
    frame_bytes_t frame = mpcp_header(desc.mac, cfg.olt_mac, OPC_REGISTER, ts);
    frame = put_field(frame, 20, 48'(desc.llid), 2);
    frame[8*22+:8] = desc.flags;
    frame = put_field(frame, 23, 48'(cfg.sync_time), 2);
    frame[8*25+:8] = desc.pending;
    frame = put_field(frame, 26, 48'(cfg.laser_on), 2);
    frame = put_field(frame, 28, 48'(cfg.laser_off), 2);
    return frame;
  endfunction

  function automatic string frame_diff(frame_bytes_t want, frame_bytes_t seen);
    for (int i = 0; i < MPCP_BYTES; i++)
    if (want[8*i+:8] !== seen[8*i+:8])
      return $sformatf("byte %0d is %02h, expected %02h", i, seen[8*i+:8], want[8*i+:8]);
    return "";
  endfunction

  function automatic cfg_t default_cfg();
    cfg_t cfg;
    cfg.disc_en       = 1'b0;
    cfg.olt_mac       = 48'h02BA_0000_0001;
    cfg.laser_on      = 16'd32;
    cfg.laser_off     = 16'd32;
    cfg.sync_time     = 16'd50;
    cfg.guard         = 16'd4;
    cfg.win_tol       = 8'd2;
    cfg.bd_tol        = 4'd4;
    cfg.gate_lead     = 16'd625;
    cfg.disc_period   = 32'd1_000_000;
    cfg.disc_len      = 16'd200;
    cfg.onu_timeout   = 32'd3_125_000;
    cfg.ack_len       = 16'd100;
    cfg.rx_reset_lead = 16'd16;
    cfg.us_seed       = '1;
    cfg.laser_on_1g   = 16'd32;
    cfg.laser_off_1g  = 16'd32;
    cfg.sync_time_1g  = 16'd54;
    cfg.disc_rate     = 2'd0;
    cfg.fec_1g        = 1'b0;
    return cfg;
  endfunction

endpackage
