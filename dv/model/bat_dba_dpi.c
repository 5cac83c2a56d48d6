#include "bat_dba_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Every value crosses as int; 32-bit fields keep their bit pattern */

void bm_dpi_dba_reset(void) { bm_dba_track_reset(); }

void bm_dpi_dba_cfg(long long cycle, int llid, int data) { bm_dba_track_cfg(cycle, llid, (uint32_t)data); }

int bm_dpi_dba_report(long long cycle, int llid, int bytes) {
  return bm_dba_track_report(cycle, llid, (uint32_t)bytes);
}

void bm_dpi_dba_registered(long long cycle, int llid, int value) { bm_dba_track_registered(cycle, llid, value); }

void bm_dpi_dba_rate(long long cycle, int llid, int rate_1g, int fec) { bm_dba_track_rate(cycle, llid, rate_1g, fec); }

void bm_dpi_dba_overheads_1g(int laser_on_1g, int laser_off_1g, int sync_time_1g) {
  bm_dba_track_overheads_1g((uint32_t)laser_on_1g, (uint32_t)laser_off_1g, (uint32_t)sync_time_1g);
}

void bm_dpi_dba_boundary(long long cycle, int dba_cycle, int laser_on, int laser_off, int sync_time, int guard,
                         int gate_lead, int poll, int onu_timeout, int horizon, int now, int lead) {
  bm_dba_params_t p;
  p.cycle = (uint32_t)dba_cycle;
  p.laser_on = (uint32_t)laser_on;
  p.laser_off = (uint32_t)laser_off;
  p.sync_time = (uint32_t)sync_time;
  p.guard = (uint32_t)guard;
  p.gate_lead = (uint32_t)gate_lead;
  p.poll = (uint32_t)poll;
  p.onu_timeout = (uint32_t)onu_timeout;
  p.horizon = (uint32_t)horizon;
  p.now = (uint32_t)now;
  p.lead = (uint32_t)lead;
  bm_dba_track_boundary(cycle, &p);
}

long long bm_dpi_dba_edge_capacity(int dba_cycle, int laser_on, int laser_off, int sync_time, int guard,
                                   int gate_lead, int poll, int onu_timeout, int now, int lead, int which) {
  bm_dba_params_t p;
  p.cycle = (uint32_t)dba_cycle;
  p.laser_on = (uint32_t)laser_on;
  p.laser_off = (uint32_t)laser_off;
  p.sync_time = (uint32_t)sync_time;
  p.guard = (uint32_t)guard;
  p.gate_lead = (uint32_t)gate_lead;
  p.poll = (uint32_t)poll;
  p.onu_timeout = (uint32_t)onu_timeout;
  p.horizon = 0;
  p.now = (uint32_t)now;
  p.lead = (uint32_t)lead;
  return bm_dba_track_edge_capacity(&p, which);
}

void bm_dpi_dba_observe(long long cycle, int llid, int len, int last) {
  bm_dba_track_observe(cycle, llid, len, last);
}

int bm_dpi_dba_close(long long end_cycle, int overload_pulses, int partial) {
  return bm_dba_track_close(end_cycle, overload_pulses, partial);
}

long long bm_dpi_dba_stat(int which) { return bm_dba_track_stat(which); }

int bm_dpi_dba_grant_tq(int bytes, int laser_on, int sync_time) {
  return (int)bm_dba_grant_tq((uint32_t)bytes, (uint32_t)laser_on, (uint32_t)sync_time);
}

int bm_dpi_dba_grant_tq_1g(int bytes, int laser_on_1g, int sync_time_1g, int fec) {
  return (int)bm_dba_grant_tq_1g((uint32_t)bytes, (uint32_t)laser_on_1g, (uint32_t)sync_time_1g, fec);
}

/* Floor and remainder, the reference for the reciprocal unit */
int bm_dpi_dba_divide(int num, int divisor, int *rem) {
  unsigned n = (unsigned)num;
  unsigned d = (unsigned)divisor;
  *rem = (int)(n % d);
  return (int)(n / d);
}

int bm_dpi_dba_selftest(void) { return bm_dba_selftest(); }

#ifdef __cplusplus
}
#endif
