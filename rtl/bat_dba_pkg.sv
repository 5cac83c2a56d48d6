// Widths and records of the allocator.
package bat_dba_pkg;
  import bat_pkg::*;

  // WIDTHS
  localparam int RATE_W = 15;  // LLID_CFG rates, 128 bytes per cycle
  localparam int RATE_SHIFT = 7;  // log2 of the rate unit
  localparam int BYTES_W = 22;  // wanted bytes, at most 128 x 32767
  localparam int CREDIT_W = 24;  // credit plus Gb, at most 4 Gb
  localparam int STAMP_W = 16;  // localTime[26:11]
  localparam int POLL_W = 16;  // poll threshold in stamp units, at most 16,382
  localparam int FOOT_W = 19;  // F(b) of any wanted byte count
  localparam int CAP_W = 17;  // capacity and footprints inside one pass
  localparam int SUM_W = 18;  // sum of the four burst overheads
  localparam int DIV_W = 21;  // divider input, 2 (D + 4C + 2) + 4 of the largest b
  localparam int COUNT_W = 9;  // 0 to 256 LLIDs
  localparam int GRANT_MAX = 65535;  // longest grant of one request

  // Sizing constants: D = ceil((b + 84) / 8), C = ceil(D / 27)
  localparam int REPORT_BYTES = 84;
  localparam int CW_DIV = 27;
  localparam int TQ_DIV = 5;
  localparam int T0_BLOCKS_TQ = 7;  // ceil(2 (11 + 4 + 2) / 5) of a REPORT-only grant

  // 1G sizing: ceil((b + R1) / 2) with R1 the REPORT's own line bytes
  localparam int REPORT_LINE_1G = 84;
  localparam int REPORT_LINE_1G_FEC = 102;
  localparam int FOOT_1G_MAX = 2 ** FOOT_W - 1;  // F1 is held here

  // LLID_CFG word as the allocator keeps it, with the pass's eligibility
  typedef struct packed {
    logic              admin_en;
    logic [RATE_W-1:0] max_rate;
    logic [RATE_W-1:0] guar_rate;
    logic              elig;       // eligible in the last pass
  } cfg_entry_t;

  typedef struct packed {
    logic [CREDIT_W-1:0] credit;
    logic [STAMP_W-1:0]  stamp;
  } acct_entry_t;

  // Served LLID of a pass, in rotation order
  typedef struct packed {
    llid_t             llid;
    logic              rate_1g;
    logic [CAP_W-1:0]  foot;
    logic [FOOT_W-1:0] unmet;
  } served_t;

  // Final grant of a served LLID, OG taken off
  typedef struct packed {
    llid_t            llid;
    logic [CAP_W-1:0] len;
  } dba_grant_t;

  // Values latched at the boundary, and those derived from them
  typedef struct packed {
    logic [STAMP_W-1:0] now_unit;
    logic [POLL_W-1:0]  poll_units;
    logic [SUM_W-1:0]   lostog;          // LASER_ON + SYNC_TIME + LASER_OFF + GUARD
    logic [CAP_W-1:0]   og;              // LASER_OFF + GUARD
    logic [SUM_W-1:0]   lostog_1g;       // the same four of the 1G overheads
    logic [CAP_W-1:0]   og_1g;           // LASER_OFF_1G + GUARD
    logic [CAP_W-1:0]   cap;             // K
    logic               cap_fits_f0;     // K >= F(0)
    logic [1:0]         cap_fits_f0_1g;  // K >= F1(0), by the LLID's fec bit
  } pass_param_t;

  // Served LLIDs with unmet excess and the capacity left, from the scan
  typedef struct packed {
    logic [COUNT_W-1:0] served;
    logic [COUNT_W-1:0] needy;
    logic [CAP_W-1:0]   left;
  } scan_result_t;

endpackage
