// Reference model imports for the allocator unit testbenches.
package tb_dba_pkg;

  import "DPI-C" function void bm_dpi_dba_reset();
  import "DPI-C" function void bm_dpi_dba_cfg(input longint cycle, input int llid, input int data);
  import "DPI-C" function int bm_dpi_dba_report(input longint cycle, input int llid, input int bytes);
  import "DPI-C" function void bm_dpi_dba_registered(input longint cycle, input int llid, input int value);
  import "DPI-C" function void bm_dpi_dba_boundary(
    input longint cycle, input int dba_cycle, input int laser_on, input int laser_off, input int sync_time,
    input int guard, input int gate_lead, input int poll, input int onu_timeout, input int horizon, input int now,
    input int lead);
  import "DPI-C" function longint bm_dpi_dba_edge_capacity(
    input int dba_cycle, input int laser_on, input int laser_off, input int sync_time, input int guard,
    input int gate_lead, input int poll, input int onu_timeout, input int now, input int lead, input int which);
  import "DPI-C" function void bm_dpi_dba_observe(input longint cycle, input int llid, input int len, input int last);
  import "DPI-C" function int bm_dpi_dba_close(input longint end_cycle, input int overload_pulses, input int partial);
  import "DPI-C" function longint bm_dpi_dba_stat(input int which);
  import "DPI-C" function int bm_dpi_dba_grant_tq(input int bytes, input int laser_on, input int sync_time);
  import "DPI-C" function int bm_dpi_dba_divide(input int num, input int divisor, output int rem);
  import "DPI-C" function void bm_dpi_dba_rate(input longint cycle, input int llid, input int rate_1g, input int fec);
  import "DPI-C" function void bm_dpi_dba_overheads_1g(input int laser_on_1g, input int laser_off_1g,
                                                       input int sync_time_1g);
  import "DPI-C" function int bm_dpi_dba_grant_tq_1g(input int bytes, input int laser_on_1g, input int sync_time_1g,
                                                     input int fec);

  // Tracker figures, as in the model's header
  localparam int STAT_PASSES = 0;
  localparam int STAT_RPT_DROP = 1;
  localparam int STAT_OVERLOAD = 2;
  localparam int STAT_NEXT_START = 3;
  localparam int STAT_START = 4;
  localparam int STAT_CAPACITY = 5;
  localparam int STAT_WANTED = 6;
  localparam int STAT_SERVED = 7;
  localparam int STAT_LEFT_OUT = 8;
  localparam int STAT_REQUESTS = 9;
  localparam int STAT_SPLITS = 10;
  localparam int STAT_POLLED = 11;
  localparam int STAT_ROUNDS = 12;
  localparam int STAT_CAPPED = 13;
  localparam int STAT_UNUSED = 14;
  localparam int STAT_RPT_LATE = 15;
  localparam int STAT_MISMATCHES = 16;
  localparam int STAT_RPT_WAITS = 17;
  localparam int STAT_AGED = 18;
  localparam int STAT_REUSED = 19;
  localparam int STAT_POLL_UNITS = 20;
  localparam int STAT_RPT_CLEARED = 21;
  localparam int STAT_SERVED_1G = 22;
  localparam int STAT_SPLITS_1G = 23;
  localparam int STAT_HELD_1G = 24;

  // Capacities met exactly by the next pass
  localparam int EDGE_POLL = 0;
  localparam int EDGE_FIRST = 1;
  localparam int EDGE_GUARANTEED = 2;
  localparam int EDGE_WANTED = 3;
  localparam int EDGE_N = 4;

endpackage
