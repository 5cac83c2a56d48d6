// Types shared by the downstream MAC and its submodules.
package bat_ds_mac_pkg;

  import bat_pkg::*;

  // SIZES
  localparam int BEAT_BYTES = AXIS_W / 8;
  localparam int BYTES_W = $clog2(BEAT_BYTES + 1);  // 0..16 bytes in a beat
  localparam int INDEX_W = 7;  // beat index within a frame
  localparam int DATA_MIN = FRAME_MIN - 4;  // padded length without FCS
  localparam int DATA_MAX = FRAME_MAX - 4;
  localparam int PAD_LAST_INDEX = DATA_MIN / BEAT_BYTES;  // 3
  localparam int PAD_LAST_BYTES = DATA_MIN % BEAT_BYTES;  // 12
  localparam int OVERSIZE_INDEX = DATA_MAX / BEAT_BYTES;  // 124
  localparam int OVERSIZE_BYTES = DATA_MAX % BEAT_BYTES;  // 12
  localparam int MPCP_BYTES = 60;  // MPCP frame without FCS
  localparam int MPCP_TS_OFFSET = 16;

  // Cycles from the start decision to the /S/ block on o_xgmii
  localparam int TX_LAT = 4;

  localparam int QUAD_W = 7;  // earliest start, in 4-byte lanes
  localparam int DEFICIT_W = 6;

  // One client beat in the ingress FIFO
  typedef struct packed {
    logic [AXIS_W-1:0]  data;
    logic [BYTES_W-1:0] bytes;  // valid bytes from byte 0, 16 except on a last beat
    logic               first;
    logic               last;
    logic               err;    // the frame ends here with an error block
    logic               bcast;
    llid_t              link;
  } beat_t;

  // What the scheduler asks of the transmit pipeline for one line cycle
  typedef struct packed {
    logic               beat;      // a beat of frame data is placed
    logic               fifo;      // taken from the FIFO head, else pad or MPCP
    logic               mpcp;
    logic [1:0]         index;     // MPCP beat
    logic               first;
    logic               last;      // FCS and /T/ follow this beat
    logic               err;       // an /E/ block replaces this beat
    logic [BYTES_W-1:0] keep;      // FIFO bytes kept, the rest are zero
    logic [BYTES_W-1:0] bytes;     // data bytes of the last beat, or of the beat a tail follows
    logic               tail;      // FCS and /T/ spilling over from the last beat
    logic [1:0]         rot;       // data byte 0 lane offset, in 4-byte lanes
    logic               sop;
    logic [1:0]         sop_quad;  // /S/ lane / 4
    logic               sop_mpcp;
    logic               sop_reg;
    logic               pre_hi;    // preamble bytes 4..7 in lanes 0..3
    logic [15:0]        llid;      // preamble LLID
    ds_side_t           side;
  } cyc_t;

  // Codewords completed by x kept blocks from position 0, for x below 297
  function automatic logic [3:0] codewords(input logic [8:0] x);
    logic [3:0] n;
    n = '0;
    for (int k = 1; k <= 10; k++) n = n + 4'(x >= 9'(CW_DATA * k));
    return n;
  endfunction

endpackage
