// Frame streams between the stages of the upstream MAC.
package bat_us_mac_pkg;

  import bat_pkg::*;

  localparam int BYTES_PER_BLK = 8;
  localparam int COUNT_W = 4;  // client bytes of one block, 0 to 8

  // Delineated blocks, one per slot, from the receive stage
  typedef struct packed {
    logic               kill;      // the open frame fails with a coding error before this block
    logic               start;     // start block, opens a frame
    logic               hdr;       // the preamble completes in this block
    logic               crc8_ok;
    logic               llid_ok;
    logic               first4;    // first client block of a frame started at byte 4
    logic [63:0]        data;      // client bytes from byte 0 in [7:0]
    logic [COUNT_W-1:0] count;
    logic               last;      // the open frame ends with this block
    logic               code_err;  // it ends on a coding error or a cut
    logic               bad;       // decoder mark on a block of the open frame
  } fblk_t;

  // Packer input, one per slot, from the check stage
  typedef struct packed {
    logic               reset;    // discard the open frame before this block
    logic [63:0]        data;
    logic [COUNT_W-1:0] count;
    logic               close;    // the open frame ends with this block
    logic               deliver;  // it passed every check and goes to the client
    logic               err;      // deliver with TUSER error
    llid_t              link;
    logic               disc;     // from a discovery window, so of no link
  } pblk_t;

endpackage
