#ifndef BAT_DBA_MODEL_H
#define BAT_DBA_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define BM_DBA_LLIDS 256
#define BM_DBA_REQ_MAX (2 * BM_DBA_LLIDS)
#define BM_DBA_DRAIN_TQ 200
#define BM_DBA_RTT_MAX_TQ 12509
#define BM_DBA_PASS_TQ 3277 /* 4,096 cycles to offer a pass's requests */
#define BM_DBA_LEAD_TAIL_TQ 6 /* placement's term now + LEAD + 6 */
#define BM_DBA_TIMEOUT_MAX ((1u << 27) - (1u << 14))
#define BM_DBA_RATE_UNIT 128
#define BM_DBA_LEN_MAX 65535
#define BM_DBA_ROUNDS 4

/* Values latched at a boundary */
typedef struct {
  uint32_t cycle;       /* DBA_CYCLE, TQ */
  uint32_t laser_on;
  uint32_t laser_off;
  uint32_t sync_time;
  uint32_t guard;
  uint32_t gate_lead;
  uint32_t poll;        /* DBA_POLL, TQ */
  uint32_t onu_timeout; /* TQ */
  uint32_t horizon;     /* next_free less localTime, TQ */
  uint32_t now;         /* localTime, TQ */
  uint32_t lead;        /* receiver reset lead in use, LEAD */
  uint32_t laser_on_1g; /* burst overheads of 1G LLIDs */
  uint32_t laser_off_1g;
  uint32_t sync_time_1g;
} bm_dba_params_t;

typedef struct {
  int llid;
  int len;
  int last;
} bm_dba_req_t;

/* Per-LLID state of the allocator and its rotation pointer */
typedef struct {
  uint32_t cfg[BM_DBA_LLIDS];     /* LLID_CFG copy that passes use */
  uint32_t pend[BM_DBA_LLIDS];    /* pending host write */
  uint8_t pend_valid[BM_DBA_LLIDS];
  uint32_t report[BM_DBA_LLIDS];
  uint8_t report_used[BM_DBA_LLIDS]; /* a pass has granted on this REPORT */
  uint32_t credit[BM_DBA_LLIDS];  /* bytes */
  uint16_t stamp[BM_DBA_LLIDS];   /* localTime[26:11] of the last grant */
  uint8_t prev_elig[BM_DBA_LLIDS];
  uint8_t registered[BM_DBA_LLIDS];
  uint8_t rate_1g[BM_DBA_LLIDS];  /* sends at 1.25 Gb/s */
  uint8_t fec[BM_DBA_LLIDS];      /* registered with 1G FEC */
  uint32_t start;
} bm_dba_state_t;

typedef struct {
  int nreq;
  bm_dba_req_t req[BM_DBA_REQ_MAX];
  int overload;
  int64_t capacity;   /* K */
  int64_t excess;     /* X after the guaranteed parts */
  int64_t unused;     /* capacity left after the remainder */
  int start;
  int next_start;
  int eligible;
  int wanted;
  int served;
  int left_out;
  int polled;         /* served with nothing to report */
  int aged;           /* polled as its age reached the threshold */
  int reused;         /* served on a REPORT that an earlier pass granted on */
  int cleared;        /* REPORTs zeroed as their LLID was not REGISTERED */
  int splits;
  int rounds;         /* excess rounds that gave out capacity */
  int capped;         /* first LLID served with footprint K */
  int served_1g;      /* 1G LLIDs served */
  int splits_1g;
  int held_1g;        /* 1G LLIDs whose F1(q) is past the 19-bit limit */
  uint32_t poll_units;
} bm_dba_result_t;

/* ARITHMETIC */
uint32_t bm_dba_grant_tq(uint32_t bytes, uint32_t laser_on, uint32_t sync_time);
uint32_t bm_dba_footprint(uint32_t bytes, const bm_dba_params_t *p);
/* 1G LLIDs: T1(b) = LASER_ON_1G + SYNC_TIME_1G + ceil((b + R1) / 2), with R1
   84, or 102 with FEC. The footprint is exact, without the allocator's
   19-bit limit, which the interface specification says changes no grant. */
uint32_t bm_dba_grant_tq_1g(uint32_t bytes, uint32_t laser_on_1g, uint32_t sync_time_1g, int fec);
uint64_t bm_dba_footprint_1g(uint32_t bytes, const bm_dba_params_t *p, int fec);

/* ONE STATE */
void bm_dba_clear(bm_dba_state_t *s);
void bm_dba_cfg_write(bm_dba_state_t *s, int llid, uint32_t data);
void bm_dba_report_write(bm_dba_state_t *s, int llid, uint32_t bytes);
void bm_dba_set_registered(bm_dba_state_t *s, int llid, int value);
void bm_dba_set_rate(bm_dba_state_t *s, int llid, int rate_1g, int fec);
/* One pass at a boundary; applies pending writes first */
void bm_dba_pass(bm_dba_state_t *s, const bm_dba_params_t *p, bm_dba_result_t *r);

/* TRACKER
   A testbench reports every input event with its cycle, each boundary, and
   every request taken or withdrawn after it was offered, and closes each pass
   once it is over. The tracker applies LLID_CFG writes and registrations up
   to the boundary cycle before the pass and the rest after it. It times each
   REPORT's write as the allocator's FIFO does and applies it before the pass
   when it is written before the scan reads its LLID. Closing returns 1 when
   the requests and the overload pulse match, and prints the difference
   otherwise. */
void bm_dba_track_reset(void);
void bm_dba_track_cfg(int64_t cycle, int llid, uint32_t data);
/* Returns 0 when the REPORT is dropped because its LLID is not REGISTERED */
int bm_dba_track_report(int64_t cycle, int llid, uint32_t bytes);
void bm_dba_track_registered(int64_t cycle, int llid, int value);
/* Rate and FEC bits of an LLID from bat_disc, taken with the boundary like a
   registration. The 1G overheads given here are latched by every later
   boundary. */
void bm_dba_track_rate(int64_t cycle, int llid, int rate_1g, int fec);
void bm_dba_track_overheads_1g(uint32_t laser_on_1g, uint32_t laser_off_1g, uint32_t sync_time_1g);
void bm_dba_track_boundary(int64_t cycle, const bm_dba_params_t *p);
void bm_dba_track_observe(int64_t cycle, int llid, int len, int last);
/* partial: the pass was cut by a reset, so what was seen need only be a
   prefix of the prediction */
int bm_dba_track_close(int64_t end_cycle, int overload_pulses, int partial);

/* Capacities at which a comparison of the next pass is met exactly, from the
   state the model expects at the next boundary with events so far: F(0), the
   first wanting LLID's F(gb), the largest sum of F(gb) over the first LLIDs
   in rotation order that is at most DBA_CYCLE, and the sum of F(q) over every
   LLID that wants a grant. -1 when no LLID wants one. */
enum { BM_DBA_EDGE_POLL = 0, BM_DBA_EDGE_FIRST, BM_DBA_EDGE_GUARANTEED, BM_DBA_EDGE_WANTED };
int64_t bm_dba_track_edge_capacity(const bm_dba_params_t *p, int which);

enum {
  BM_DBA_STAT_PASSES = 0,
  BM_DBA_STAT_RPT_DROP,
  BM_DBA_STAT_OVERLOAD,
  BM_DBA_STAT_NEXT_START,
  BM_DBA_STAT_START,
  BM_DBA_STAT_CAPACITY,
  BM_DBA_STAT_WANTED,
  BM_DBA_STAT_SERVED,
  BM_DBA_STAT_LEFT_OUT,
  BM_DBA_STAT_REQUESTS,
  BM_DBA_STAT_SPLITS,
  BM_DBA_STAT_POLLED,
  BM_DBA_STAT_ROUNDS,
  BM_DBA_STAT_CAPPED,
  BM_DBA_STAT_UNUSED,
  BM_DBA_STAT_RPT_LATE,
  BM_DBA_STAT_MISMATCHES,
  BM_DBA_STAT_RPT_WAITS,
  BM_DBA_STAT_AGED,
  BM_DBA_STAT_REUSED,
  BM_DBA_STAT_POLL_UNITS,
  BM_DBA_STAT_RPT_CLEARED,
  BM_DBA_STAT_SERVED_1G,
  BM_DBA_STAT_SPLITS_1G,
  BM_DBA_STAT_HELD_1G,
  BM_DBA_STAT_N
};
/* Figures of the last closed pass; RPT_DROP, RPT_LATE, RPT_WAITS, RPT_CLEARED
   and MISMATCHES are running counts */
int64_t bm_dba_track_stat(int which);

int bm_dba_selftest(void);

#ifdef __cplusplus
}
#endif

#endif
