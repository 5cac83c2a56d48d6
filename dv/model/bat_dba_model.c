#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bat_dba_model.h"

#define BM_DBA_REPORT_FOOTPRINT 84
#define BM_DBA_CW_DATA 27
#define BM_DBA_CW_PAR 4
#define BM_DBA_OBSERVED_MAX 1024
#define BM_DBA_R1 84      /* line bytes of a REPORT at 1.25 Gb/s */
#define BM_DBA_R1_FEC 102 /* the same with FEC */
#define BM_DBA_FOOTPRINT_LIMIT ((1u << 19) - 1)

/* ARITHMETIC */

uint32_t bm_dba_grant_tq(uint32_t bytes, uint32_t laser_on, uint32_t sync_time) {
  uint64_t data = ((uint64_t)bytes + BM_DBA_REPORT_FOOTPRINT + 7) / 8;
  uint64_t codewords = (data + BM_DBA_CW_DATA - 1) / BM_DBA_CW_DATA;
  uint64_t blocks = data + BM_DBA_CW_PAR * codewords + 2;
  return laser_on + sync_time + (uint32_t)((2 * blocks + 4) / 5);
}

uint32_t bm_dba_footprint(uint32_t bytes, const bm_dba_params_t *p) {
  return bm_dba_grant_tq(bytes, p->laser_on, p->sync_time) + p->laser_off + p->guard;
}

uint32_t bm_dba_grant_tq_1g(uint32_t bytes, uint32_t laser_on_1g, uint32_t sync_time_1g, int fec) {
  uint64_t line = (uint64_t)bytes + (fec ? BM_DBA_R1_FEC : BM_DBA_R1);
  return laser_on_1g + sync_time_1g + (uint32_t)((line + 1) / 2);
}

uint64_t bm_dba_footprint_1g(uint32_t bytes, const bm_dba_params_t *p, int fec) {
  return (uint64_t)bm_dba_grant_tq_1g(bytes, p->laser_on_1g, p->sync_time_1g, fec) + p->laser_off_1g + p->guard;
}

/* Footprint of b bytes at the LLID's own rate */
static int64_t llid_footprint(uint32_t bytes, const bm_dba_params_t *p, int rate_1g, int fec) {
  if (rate_1g) return (int64_t)bm_dba_footprint_1g(bytes, p, fec);
  return bm_dba_footprint(bytes, p);
}

static uint32_t min_u32(uint32_t a, uint32_t b) { return a < b ? a : b; }

static int ceil_log2(int n) {
  int r = 0;
  while ((1 << r) < n) r++;
  return r;
}

/* ONE STATE */

void bm_dba_clear(bm_dba_state_t *s) { memset(s, 0, sizeof *s); }

void bm_dba_cfg_write(bm_dba_state_t *s, int llid, uint32_t data) {
  s->pend[llid & 0xFF] = data;
  s->pend_valid[llid & 0xFF] = 1;
}

void bm_dba_report_write(bm_dba_state_t *s, int llid, uint32_t bytes) {
  s->report[llid & 0xFF] = bytes;
  s->report_used[llid & 0xFF] = 0;
}

void bm_dba_set_registered(bm_dba_state_t *s, int llid, int value) { s->registered[llid & 0xFF] = value != 0; }

void bm_dba_set_rate(bm_dba_state_t *s, int llid, int rate_1g, int fec) {
  s->rate_1g[llid & 0xFF] = rate_1g != 0;
  s->fec[llid & 0xFF] = fec != 0;
}

/* Per-LLID figures of the last pass, kept for mismatch reports */
typedef struct {
  uint8_t eligible, wants, poll, served, left_out, rate_1g, fec;
  uint32_t gbytes, mbytes, q, entitled, gb, age;
  int64_t footprint, unmet;
} dba_detail_t;

static dba_detail_t detail[BM_DBA_LLIDS];

void bm_dba_pass(bm_dba_state_t *s, const bm_dba_params_t *p, bm_dba_result_t *r) {
  memset(r, 0, sizeof *r);
  memset(detail, 0, sizeof detail);

  for (int i = 0; i < BM_DBA_LLIDS; i++) {
    if (s->pend_valid[i]) s->cfg[i] = s->pend[i];
    s->pend_valid[i] = 0;
  }

  /* Capacity */
  uint32_t overhead = p->laser_off + p->guard;
  uint32_t overhead_1g = p->laser_off_1g + p->guard;
  int64_t h0 = (int64_t)p->gate_lead + BM_DBA_DRAIN_TQ + BM_DBA_RTT_MAX_TQ;
  if ((int64_t)p->lead + BM_DBA_LEAD_TAIL_TQ > h0) h0 = (int64_t)p->lead + BM_DBA_LEAD_TAIL_TQ;
  h0 += BM_DBA_PASS_TQ;
  int64_t beyond = (int64_t)p->horizon - h0;
  if (beyond < 0) beyond = 0;
  int64_t capacity = (int64_t)p->cycle - beyond;
  if (capacity < 0) capacity = 0;
  r->capacity = capacity;

  /* Demand and poll */
  uint32_t poll_units = min_u32(p->poll >> 11, min_u32(p->onu_timeout, BM_DBA_TIMEOUT_MAX) >> 13);
  r->poll_units = poll_units;
  uint16_t unit = (uint16_t)(p->now >> 11);
  for (int i = 0; i < BM_DBA_LLIDS; i++) {
    dba_detail_t *d = &detail[i];
    uint32_t cfg = s->cfg[i];
    d->eligible = s->registered[i] && (cfg >> 31);
    d->rate_1g = s->rate_1g[i];
    d->fec = s->fec[i];
    if (!d->eligible) continue;
    r->eligible++;
    uint32_t g = cfg & 0x7FFF;
    uint32_t m = (cfg >> 16) & 0x7FFF;
    d->gbytes = BM_DBA_RATE_UNIT * min_u32(g, m);
    d->mbytes = BM_DBA_RATE_UNIT * m;
    d->q = min_u32(s->report[i], d->mbytes);
    d->entitled = d->gbytes + s->credit[i];
    d->gb = min_u32(d->q, d->entitled);
    d->age = (uint16_t)(unit - s->stamp[i]);
    d->poll = !s->prev_elig[i] || d->age >= poll_units;
    d->wants = d->q > 0 || d->poll;
    if (d->wants) r->wanted++;
  }

  /* Guaranteed parts in rotation */
  int start = (int)(s->start & 0xFF);
  int next_start = -1;
  int first = 1;
  int64_t left = capacity;
  r->start = start;
  for (int j = 0; j < BM_DBA_LLIDS; j++) {
    int i = (start + j) & 0xFF;
    dba_detail_t *d = &detail[i];
    if (!d->wants) continue;
    int64_t need = llid_footprint(d->gb, p, d->rate_1g, d->fec);
    int64_t f0 = llid_footprint(0, p, d->rate_1g, d->fec);
    if (need <= left) {
      d->served = 1;
      d->footprint = need;
      left -= need;
    } else if (first && left >= f0) {
      d->served = 1;
      d->footprint = left;
      left = 0;
      r->capped = 1;
    } else {
      d->left_out = 1;
      if (next_start < 0) next_start = i;
    }
    first = 0;
  }

  /* Excess */
  r->excess = left;
  for (int i = 0; i < BM_DBA_LLIDS; i++) {
    dba_detail_t *d = &detail[i];
    if (!d->served) continue;
    int64_t want = llid_footprint(d->q, p, d->rate_1g, d->fec);
    d->unmet = want - d->footprint;
    if (d->rate_1g && want > BM_DBA_FOOTPRINT_LIMIT) r->held_1g++;
  }
  for (int round = 0; round < BM_DBA_ROUNDS; round++) {
    int n = 0;
    for (int i = 0; i < BM_DBA_LLIDS; i++) n += detail[i].served && detail[i].unmet > 0;
    if (n == 0) break;
    int64_t share = left >> ceil_log2(n);
    if (share == 0) break;
    for (int i = 0; i < BM_DBA_LLIDS; i++) {
      dba_detail_t *d = &detail[i];
      if (!d->served || d->unmet <= 0) continue;
      int64_t give = d->unmet < share ? d->unmet : share;
      d->footprint += give;
      d->unmet -= give;
      left -= give;
    }
    r->rounds++;
  }
  for (int j = 0; j < BM_DBA_LLIDS && left > 0; j++) {
    dba_detail_t *d = &detail[(start + j) & 0xFF];
    if (!d->served || d->unmet <= 0) continue;
    int64_t give = d->unmet < left ? d->unmet : left;
    d->footprint += give;
    d->unmet -= give;
    left -= give;
  }
  r->unused = left;

  /* Grants in rotation order */
  for (int j = 0; j < BM_DBA_LLIDS; j++) {
    int i = (start + j) & 0xFF;
    dba_detail_t *d = &detail[i];
    if (!d->served) continue;
    r->served++;
    if (d->q == 0) r->polled++;
    if (d->q == 0 && s->prev_elig[i]) r->aged++;
    if (d->q > 0 && s->report_used[i]) r->reused++;
    r->served_1g += d->rate_1g;
    int64_t og = d->rate_1g ? overhead_1g : overhead;
    int64_t len = d->footprint - og;
    if (len > BM_DBA_LEN_MAX) {
      int64_t both = len - og;
      r->splits_1g += d->rate_1g;
      r->req[r->nreq++] = (bm_dba_req_t){i, (int)((both + 1) / 2), 0};
      r->req[r->nreq++] = (bm_dba_req_t){i, (int)(both / 2), 1};
      r->splits++;
    } else {
      r->req[r->nreq++] = (bm_dba_req_t){i, (int)len, 1};
    }
  }

  /* Credit, stamps, REPORTs */
  for (int i = 0; i < BM_DBA_LLIDS; i++) {
    dba_detail_t *d = &detail[i];
    if (!s->registered[i]) {
      r->cleared += s->report[i] != 0;
      s->report[i] = 0;
    }
    if (d->served && d->q > 0) s->report_used[i] = 1;
    if (d->served) {
      s->credit[i] = 0;
      s->stamp[i] = unit;
    } else if (d->left_out) {
      r->left_out++;
      s->credit[i] = min_u32(s->credit[i] + d->gbytes, 3 * d->gbytes);
    } else {
      s->credit[i] = 0;
    }
    s->prev_elig[i] = d->eligible;
  }
  r->overload = r->left_out > 0 || r->capped;
  r->next_start = next_start >= 0 ? next_start : (start + 1) & 0xFF;
  s->start = (uint32_t)r->next_start;
}

/* TRACKER */

enum { EV_CFG = 0, EV_RPT, EV_REG, EV_RATE };

typedef struct {
  int kind;
  int64_t cycle;   /* taken, or the registration bit's first cycle */
  int llid;
  uint32_t value;
  int dropped;     /* a REPORT for an LLID that was not REGISTERED */
  int64_t written; /* REPORT table write cycle */
} dba_event_t;

static struct {
  bm_dba_state_t state;
  dba_event_t *events;
  int nevents, events_cap;
  uint8_t registered[BM_DBA_LLIDS];
  int64_t last_write;
  int open;
  int64_t boundary;
  bm_dba_params_t params;
  bm_dba_req_t observed[BM_DBA_OBSERVED_MAX];
  int nobserved;
  int64_t passes, rpt_drop, mismatches, rpt_late, rpt_waits, rpt_cleared;
  int overload;
  int started;
  bm_dba_result_t last;
  uint32_t laser_on_1g, laser_off_1g, sync_time_1g;
} trk;

void bm_dba_track_reset(void) {
  bm_dba_clear(&trk.state);
  trk.nevents = 0;
  memset(trk.registered, 0, sizeof trk.registered);
  trk.last_write = INT64_MIN / 2;
  trk.open = 0;
  trk.nobserved = 0;
  trk.passes = 0;
  trk.rpt_drop = 0;
  trk.overload = 0;
  trk.started = 1;
  memset(&trk.last, 0, sizeof trk.last);
}

static void push_event(int kind, int64_t cycle, int llid, uint32_t value, int dropped) {
  if (!trk.started) bm_dba_track_reset();
  if (trk.nevents == trk.events_cap) {
    trk.events_cap = trk.events_cap ? 2 * trk.events_cap : 4096;
    trk.events = realloc(trk.events, sizeof(dba_event_t) * (size_t)trk.events_cap);
    if (!trk.events) {
      printf("bat_dba model: out of memory\n");
      exit(2);
    }
  }
  trk.events[trk.nevents++] = (dba_event_t){kind, cycle, llid & 0xFF, value, dropped, 0};
}

void bm_dba_track_cfg(int64_t cycle, int llid, uint32_t data) { push_event(EV_CFG, cycle, llid, data, 0); }

int bm_dba_track_report(int64_t cycle, int llid, uint32_t bytes) {
  if (!trk.started) bm_dba_track_reset();
  int dropped = !trk.registered[llid & 0xFF];
  trk.rpt_drop += dropped;
  push_event(EV_RPT, cycle, llid, bytes, dropped);
  return !dropped;
}

void bm_dba_track_registered(int64_t cycle, int llid, int value) {
  if (!trk.started) bm_dba_track_reset();
  trk.registered[llid & 0xFF] = value != 0;
  push_event(EV_REG, cycle, llid, value != 0, 0);
}

void bm_dba_track_rate(int64_t cycle, int llid, int rate_1g, int fec) {
  push_event(EV_RATE, cycle, llid, (uint32_t)(rate_1g != 0) | (uint32_t)(fec != 0) << 1, 0);
}

void bm_dba_track_overheads_1g(uint32_t laser_on_1g, uint32_t laser_off_1g, uint32_t sync_time_1g) {
  trk.laser_on_1g = laser_on_1g;
  trk.laser_off_1g = laser_off_1g;
  trk.sync_time_1g = sync_time_1g;
}

void bm_dba_track_boundary(int64_t cycle, const bm_dba_params_t *p) {
  if (!trk.started) bm_dba_track_reset();
  if (trk.open) {
    printf("bat_dba model: boundary at cycle %lld while the previous pass is open\n", (long long)cycle);
    trk.mismatches++;
  }
  trk.open = 1;
  trk.boundary = cycle;
  trk.params = *p;
  trk.params.laser_on_1g = trk.laser_on_1g;
  trk.params.laser_off_1g = trk.laser_off_1g;
  trk.params.sync_time_1g = trk.sync_time_1g;
  trk.nobserved = 0;
}

void bm_dba_track_observe(int64_t cycle, int llid, int len, int last) {
  (void)cycle;
  if (trk.nobserved < BM_DBA_OBSERVED_MAX)
    trk.observed[trk.nobserved] = (bm_dba_req_t){llid & 0xFF, len, last != 0};
  trk.nobserved++;
}

static void apply_event(bm_dba_state_t *s, const dba_event_t *e) {
  switch (e->kind) {
    case EV_CFG: bm_dba_cfg_write(s, e->llid, e->value); break;
    case EV_RPT:
      if (!e->dropped) bm_dba_report_write(s, e->llid, e->value);
      break;
    case EV_RATE: bm_dba_set_rate(s, e->llid, (int)(e->value & 1), (int)(e->value >> 1 & 1)); break;
    default: bm_dba_set_registered(s, e->llid, (int)e->value); break;
  }
}

static int same_req(const bm_dba_req_t *a, const bm_dba_req_t *b) {
  return a->llid == b->llid && a->len == b->len && a->last == b->last;
}

/* What was seen must be the prediction, less requests of LLIDs deregistered
   during the pass (those are dropped), and with a cut pass only a prefix */
static int requests_match(const bm_dba_result_t *r, const uint8_t *may_drop, int partial) {
  int seen = 0;
  if (trk.nobserved > BM_DBA_OBSERVED_MAX) return 0;
  for (int i = 0; i < r->nreq; i++) {
    if (seen < trk.nobserved && same_req(&r->req[i], &trk.observed[seen])) {
      seen++;
    } else if (partial && seen == trk.nobserved) {
      break;
    } else if (!may_drop[r->req[i].llid]) {
      return 0;
    }
  }
  return seen == trk.nobserved;
}

static void print_requests(const char *label, const bm_dba_req_t *req, int n, int from) {
  printf("  %s (%d):", label, n);
  int to = from + 12 < n ? from + 12 : n;
  if (from > 0) printf(" ...");
  for (int i = from; i < to; i++) printf(" %d/%d%s", req[i].llid, req[i].len, req[i].last ? "" : "+");
  if (to < n) printf(" ...");
  printf("\n");
}

static void report_mismatch(const bm_dba_result_t *r, int overload_pulses, int partial) {
  const bm_dba_params_t *p = &trk.params;
  int diff = 0;
  int seen = trk.nobserved < BM_DBA_OBSERVED_MAX ? trk.nobserved : BM_DBA_OBSERVED_MAX;
  while (diff < r->nreq && diff < seen && same_req(&r->req[diff], &trk.observed[diff])) diff++;
  printf("bat_dba model: pass %lld from cycle %lld does not match%s\n", (long long)trk.passes,
         (long long)trk.boundary, partial ? " (cut by reset)" : "");
  printf("  boundary: now %u cycle %u horizon %u lead %u laser %u/%u sync %u guard %u poll %u timeout %u, "
         "1G laser %u/%u sync %u\n",
         p->now, p->cycle, p->horizon, p->gate_lead, p->laser_on, p->laser_off, p->sync_time, p->guard, p->poll,
         p->onu_timeout, p->laser_on_1g, p->laser_off_1g, p->sync_time_1g);
  printf("  model: K %lld start %d eligible %d wanted %d served %d left out %d capped %d X %lld unused %lld "
         "poll threshold %u\n",
         (long long)r->capacity, r->start, r->eligible, r->wanted, r->served, r->left_out, r->capped,
         (long long)r->excess, (long long)r->unused, r->poll_units);
  int from = diff > 4 ? diff - 4 : 0;
  print_requests("expected", r->req, r->nreq, from);
  print_requests("seen    ", trk.observed, seen, from);
  if (!partial) printf("  overload expected %d, pulses seen %d\n", r->overload, overload_pulses);
  int llid = diff < r->nreq ? r->req[diff].llid : (diff < seen ? trk.observed[diff].llid : -1);
  if (llid >= 0) {
    const dba_detail_t *d = &detail[llid];
    printf("  LLID %d: eligible %d wants %d poll %d (age %u) served %d left out %d Gb %u Mb %u q %u E %u gb %u "
           "footprint %lld 1G %d FEC %d\n",
           llid, d->eligible, d->wants, d->poll, d->age, d->served, d->left_out, d->gbytes, d->mbytes, d->q,
           d->entitled, d->gb, (long long)d->footprint, d->rate_1g, d->fec);
  }
}

/* Runs the open pass on st with the first count queued events, each applied
   before the pass when the pass sees it and after it otherwise. The FIFO
   writes one REPORT per cycle, and the head waits a cycle when the scan reads
   its LLID in that cycle. The scan reads LLID (start + i) mod 256 in cycle
   b + 1 + i. Configuration writes and registrations are taken with the
   boundary. */
static void run_pass(bm_dba_state_t *st, int64_t *last_write, int count, int64_t end_cycle, uint8_t *may_drop,
                     bm_dba_result_t *result, int record) {
  static uint8_t before[1 << 16];
  int64_t b = trk.boundary;
  int start = (int)(st->start & 0xFF);
  memset(may_drop, 0, BM_DBA_LLIDS);
  for (int i = 0; i < count; i++) {
    dba_event_t *e = &trk.events[i];
    int64_t read = b + 1 + ((e->llid - start) & 0xFF);
    if (e->kind == EV_RPT) {
      int64_t w = e->cycle + 1 > *last_write + 1 ? e->cycle + 1 : *last_write + 1;
      if (w == read) {
        w++;
        trk.rpt_waits += record;
      }
      *last_write = w;
      before[i] = w < read;
      if (record && !before[i] && w <= end_cycle && !e->dropped) trk.rpt_late++;
    } else {
      before[i] = e->cycle <= b;
      if (e->kind == EV_REG && e->cycle > b && e->cycle <= end_cycle) may_drop[e->llid] = 1;
    }
  }
  for (int i = 0; i < count; i++)
    if (before[i]) apply_event(st, &trk.events[i]);
  bm_dba_pass(st, &trk.params, result);
  for (int i = 0; i < count; i++)
    if (!before[i]) apply_event(st, &trk.events[i]);
}

int bm_dba_track_close(int64_t end_cycle, int overload_pulses, int partial) {
  static bm_dba_result_t result;
  uint8_t may_drop[BM_DBA_LLIDS];

  if (!trk.started) bm_dba_track_reset();
  if (!trk.open) {
    printf("bat_dba model: pass closed at cycle %lld with none open\n", (long long)end_cycle);
    trk.mismatches++;
    return 0;
  }

  /* Events after the pass are left for the next one */
  int count = 0;
  while (count < trk.nevents && trk.events[count].cycle <= end_cycle) count++;
  if (count > 1 << 16) {
    printf("bat_dba model: too many events in pass %lld\n", (long long)trk.passes);
    trk.mismatches++;
    count = 1 << 16;
  }
  run_pass(&trk.state, &trk.last_write, count, end_cycle, may_drop, &result, 1);
  memmove(trk.events, trk.events + count, sizeof(dba_event_t) * (size_t)(trk.nevents - count));
  trk.nevents -= count;

  int ok = requests_match(&result, may_drop, partial);
  if (!partial) ok = ok && (overload_pulses > 0) == result.overload;
  if (!ok) {
    report_mismatch(&result, overload_pulses, partial);
    trk.mismatches++;
  }
  trk.last = result;
  trk.overload = result.overload;
  trk.rpt_cleared += result.cleared;
  if (!partial) trk.passes++;
  trk.open = 0;
  trk.nobserved = 0;
  return ok;
}

int64_t bm_dba_track_edge_capacity(const bm_dba_params_t *p, int which) {
  static bm_dba_state_t st;
  static bm_dba_result_t result;
  uint8_t may_drop[BM_DBA_LLIDS];
  int64_t last_write = trk.last_write;

  if (!trk.started) bm_dba_track_reset();
  st = trk.state;
  if (trk.open) {
    int count = trk.nevents < 1 << 16 ? trk.nevents : 1 << 16;
    run_pass(&st, &last_write, count, INT64_MAX, may_drop, &result, 0);
  } else {
    for (int i = 0; i < trk.nevents; i++) apply_event(&st, &trk.events[i]);
  }

  /* Demand of the next pass at full capacity, in rotation order */
  bm_dba_params_t full = *p;
  full.horizon = 0;
  full.laser_on_1g = trk.laser_on_1g;
  full.laser_off_1g = trk.laser_off_1g;
  full.sync_time_1g = trk.sync_time_1g;
  int start = (int)(st.start & 0xFF);
  bm_dba_pass(&st, &full, &result);
  int64_t first = -1, guaranteed = 0, wanted = 0, fitting = 0;
  for (int j = 0; j < BM_DBA_LLIDS; j++) {
    const dba_detail_t *d = &detail[(start + j) & 0xFF];
    if (!d->wants) continue;
    int64_t need = llid_footprint(d->gb, &full, d->rate_1g, d->fec);
    if (first < 0) first = need;
    guaranteed += need;
    if (guaranteed <= (int64_t)p->cycle) fitting = guaranteed;
    wanted += llid_footprint(d->q, &full, d->rate_1g, d->fec);
  }
  switch (which) {
    case BM_DBA_EDGE_POLL: return bm_dba_footprint(0, p);
    case BM_DBA_EDGE_FIRST: return first;
    case BM_DBA_EDGE_GUARANTEED: return fitting > 0 ? fitting : -1;
    case BM_DBA_EDGE_WANTED: return first < 0 ? -1 : wanted;
    default: return -1;
  }
}

int64_t bm_dba_track_stat(int which) {
  switch (which) {
    case BM_DBA_STAT_PASSES: return trk.passes;
    case BM_DBA_STAT_RPT_DROP: return trk.rpt_drop;
    case BM_DBA_STAT_OVERLOAD: return trk.overload;
    case BM_DBA_STAT_NEXT_START: return trk.state.start;
    case BM_DBA_STAT_START: return trk.last.start;
    case BM_DBA_STAT_CAPACITY: return trk.last.capacity;
    case BM_DBA_STAT_WANTED: return trk.last.wanted;
    case BM_DBA_STAT_SERVED: return trk.last.served;
    case BM_DBA_STAT_LEFT_OUT: return trk.last.left_out;
    case BM_DBA_STAT_REQUESTS: return trk.last.nreq;
    case BM_DBA_STAT_SPLITS: return trk.last.splits;
    case BM_DBA_STAT_POLLED: return trk.last.polled;
    case BM_DBA_STAT_ROUNDS: return trk.last.rounds;
    case BM_DBA_STAT_CAPPED: return trk.last.capped;
    case BM_DBA_STAT_UNUSED: return trk.last.unused;
    case BM_DBA_STAT_RPT_LATE: return trk.rpt_late;
    case BM_DBA_STAT_MISMATCHES: return trk.mismatches;
    case BM_DBA_STAT_RPT_WAITS: return trk.rpt_waits;
    case BM_DBA_STAT_AGED: return trk.last.aged;
    case BM_DBA_STAT_REUSED: return trk.last.reused;
    case BM_DBA_STAT_POLL_UNITS: return trk.last.poll_units;
    case BM_DBA_STAT_RPT_CLEARED: return trk.rpt_cleared;
    case BM_DBA_STAT_SERVED_1G: return trk.last.served_1g;
    case BM_DBA_STAT_SPLITS_1G: return trk.last.splits_1g;
    case BM_DBA_STAT_HELD_1G: return trk.last.held_1g;
    default: return -1;
  }
}

/* SELF-TEST AGAINST HAND-COMPUTED VALUES */

static int st_failures, st_checks;

#define DBA_CHECK(cond, ...)                              \
  do {                                                    \
    st_checks++;                                          \
    if (!(cond)) {                                        \
      st_failures++;                                      \
      printf("FAIL %s:%d: ", __FILE__, __LINE__);         \
      printf(__VA_ARGS__);                                \
      printf("\n");                                       \
    }                                                     \
  } while (0)

static bm_dba_params_t default_params(void) {
  bm_dba_params_t p = {62500, 32, 32, 50, 4, 625, 312500, 3125000, 0, 0};
  return p;
}

static uint32_t rates(int enable, uint32_t max_rate, uint32_t guaranteed) {
  return (uint32_t)enable << 31 | max_rate << 16 | guaranteed;
}

static int grants_are(const bm_dba_result_t *r, int n, const int *expect) {
  if (r->nreq != n) return 0;
  for (int i = 0; i < n; i++)
    if (r->req[i].llid != expect[3 * i] || r->req[i].len != expect[3 * i + 1] || r->req[i].last != expect[3 * i + 2])
      return 0;
  return 1;
}

/* H0 with the default GATE_LEAD of 625 TQ */
#define ST_H0 (625 + 200 + 12509 + 3277)

static void selftest_arithmetic(void) {
  /* T(0): D 11, C 1, 17 blocks, ceil(34/5) = 7 */
  DBA_CHECK(bm_dba_grant_tq(0, 32, 50) == 89, "T(0) is %u", bm_dba_grant_tq(0, 32, 50));
  /* 132 bytes fill 27 blocks, one more byte needs a second codeword */
  DBA_CHECK(bm_dba_grant_tq(132, 32, 50) == 96, "T(132) is %u", bm_dba_grant_tq(132, 32, 50));
  DBA_CHECK(bm_dba_grant_tq(133, 32, 50) == 98, "T(133) is %u", bm_dba_grant_tq(133, 32, 50));
  /* D 136, C 6, 162 blocks, ceil(324/5) = 65 */
  DBA_CHECK(bm_dba_grant_tq(1000, 32, 50) == 147, "T(1000) is %u", bm_dba_grant_tq(1000, 32, 50));
  /* D 65545, C 2428, 75259 blocks, ceil(150518/5) = 30104 */
  DBA_CHECK(bm_dba_grant_tq(524272, 32, 50) == 30186, "T(524272) is %u", bm_dba_grant_tq(524272, 32, 50));
  /* Largest Mb, 128 x 32767: D 524283, C 19418, 601957 blocks,
     ceil(1203914/5) = 240783 */
  DBA_CHECK(bm_dba_grant_tq(4194176, 32, 50) == 240865, "T(4194176) is %u", bm_dba_grant_tq(4194176, 32, 50));
  DBA_CHECK(bm_dba_grant_tq(0, 0, 0) == 7 && bm_dba_grant_tq(0, 100, 7) == 114, "T(0) follows LASER_ON and SYNC_TIME");
  bm_dba_params_t p = default_params();
  DBA_CHECK(bm_dba_footprint(0, &p) == 125, "F(0) is %u", bm_dba_footprint(0, &p));
}

static void selftest_passes(void) {
  bm_dba_state_t s;
  bm_dba_result_t r;
  bm_dba_params_t p = default_params();
  p.cycle = 15625;

  /* LLID 0: Gb 128, Mb 1280, REPORT 1000. LLID 1: nothing queued. LLID 2:
     Gb = Mb = 128, REPORT 5000. Every LLID is new, so each is polled. */
  bm_dba_clear(&s);
  for (int i = 0; i < 3; i++) bm_dba_set_registered(&s, i, 1);
  bm_dba_cfg_write(&s, 0, rates(1, 10, 1));
  bm_dba_cfg_write(&s, 1, rates(1, 0, 0));
  bm_dba_cfg_write(&s, 2, rates(1, 1, 1));
  bm_dba_report_write(&s, 0, 1000);
  bm_dba_report_write(&s, 2, 5000);
  p.now = 4096;
  bm_dba_pass(&s, &p, &r);
  {
    /* F(128) 132, F(0) 125, F(128) 132; LLID 0 takes 51 TQ of excess up to F(1000) 183 */
    const int expect[] = {0, 147, 1, 1, 89, 1, 2, 96, 1};
    DBA_CHECK(grants_are(&r, 3, expect) && !r.overload && s.start == 1 && r.rounds == 1, "first pass");
    DBA_CHECK(r.capacity == 15625 && r.excess == 15236 && r.unused == 15185, "first pass capacity");
  }

  /* No new REPORT, and K = 250 from the horizon. From LLID 1: 1 has nothing
     and no poll due, 2 takes 132 on its old REPORT, 0 needs 132 of the 118
     left and is left out. */
  p.horizon = ST_H0 + 15625 - 250;
  p.now = 4096 + 15625;
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {2, 96, 1};
    DBA_CHECK(grants_are(&r, 1, expect) && r.overload && !r.capped && r.reused == 1 && s.start == 0 &&
                  s.credit[0] == 128,
              "REPORT used again, overload pass");
  }

  /* Full capacity: LLID 0 first with E = 256, F(256) = 140, then excess to 183 */
  p.horizon = 0;
  p.now = 4096 + 2 * 15625;
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {0, 147, 1, 2, 96, 1};
    DBA_CHECK(grants_are(&r, 2, expect) && !r.overload && s.start == 1 && s.credit[0] == 0, "credit pass");
  }

  /* LLID 2 is not REGISTERED at this boundary: no grant and its REPORT is
     gone. Registered again, it is polled with nothing queued. */
  bm_dba_set_registered(&s, 2, 0);
  p.now = 4096 + 3 * 15625;
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {0, 147, 1};
    DBA_CHECK(grants_are(&r, 1, expect) && s.report[2] == 0 && r.cleared == 1 && s.start == 2,
              "REPORT of an LLID not registered");
  }
  bm_dba_set_registered(&s, 2, 1);
  p.now = 4096 + 4 * 15625;
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {2, 89, 1, 0, 147, 1};
    DBA_CHECK(grants_are(&r, 2, expect) && r.polled == 1 && r.aged == 0, "registered again with no REPORT");
  }

  /* H0 is 16,611 TQ: a horizon one past it takes 1 TQ */
  p.horizon = ST_H0;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.capacity == 15625, "horizon at H0");
  p.horizon = ST_H0 + 1;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.capacity == 15624, "horizon 1 TQ past H0");
  p.horizon = 0;

  /* Poll: 4096 TQ is 2 units. Stamps are unit 2; unit 3 is not due, unit 4 is. */
  p.poll = 4096;
  bm_dba_clear(&s);
  bm_dba_set_registered(&s, 7, 1);
  bm_dba_cfg_write(&s, 7, rates(1, 10, 0));
  p.now = 4096;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 1 && r.req[0].llid == 7 && r.req[0].len == 89, "new LLID polled");
  p.now = 6144 + 2047;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 0, "poll one unit after the stamp");
  p.now = 8192;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 1 && r.req[0].len == 89 && r.aged == 1, "poll two units after the stamp");
  /* Across the wrap: unit 0xFFFF to unit 1 is 2 units */
  p.now = 0xFFFFF800u;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 1, "poll before the wrap");
  p.now = 0x00000800u;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 1, "poll across the wrap");
  /* Not admin-enabled: no grant, and polled again once enabled */
  bm_dba_cfg_write(&s, 7, rates(0, 10, 0));
  p.now = 0x00001000u;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 0 && r.eligible == 0, "admin disable");
  bm_dba_cfg_write(&s, 7, rates(1, 10, 0));
  p.now = 0x00001000u;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 1, "poll after eligibility returns");

  /* Clamped threshold. DBA_POLL and ONU_TIMEOUT at their largest give
     (2^27 - 2^14) >> 13 = 16382 units, DBA_POLL = 2^27 (65536 units) gives
     the same, and ONU_TIMEOUT one below the clamp gives 16381. */
  bm_dba_clear(&s);
  p = default_params();
  p.cycle = 15625;
  p.poll = 0xFFFFFFFFu;
  p.onu_timeout = 0xFFFFFFFFu;
  bm_dba_set_registered(&s, 7, 1);
  bm_dba_cfg_write(&s, 7, rates(1, 10, 0));
  p.now = 2 * 2048;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 1 && r.poll_units == 16382, "threshold of the largest DBA_POLL and ONU_TIMEOUT");
  p.now = (2 + 16381) * 2048;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 0, "age 16381 of 16382");
  p.now = (2 + 16382) * 2048;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 1 && r.aged == 1, "age 16382 of 16382");
  p.poll = 1u << 27;
  p.now = (16384 + 16381) * 2048;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 0 && r.poll_units == 16382, "DBA_POLL of 2^27, age 16381");
  p.now = (16384 + 16382) * 2048;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 1, "DBA_POLL of 2^27, age 16382");
  p.poll = 0xFFFFFFFFu;
  p.onu_timeout = BM_DBA_TIMEOUT_MAX - 1;
  p.now = (32766 + 16380) * 2048;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 0 && r.poll_units == 16381, "ONU_TIMEOUT below the clamp, age 16380");
  p.now = (32766 + 16381) * 2048;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 1, "ONU_TIMEOUT below the clamp, age 16381");

  /* Excess rounds. K 2000, three LLIDs with Gb 0 and REPORT 100000, F(100000)
     5866. Shares 406, 101, 26, 6 to each, then 8 to LLID 0. */
  bm_dba_clear(&s);
  p = default_params();
  p.cycle = 15625;
  p.horizon = ST_H0 + 15625 - 2000;
  for (int i = 0; i < 3; i++) {
    bm_dba_set_registered(&s, i, 1);
    bm_dba_cfg_write(&s, i, rates(1, 32767, 0));
    bm_dba_report_write(&s, i, 100000);
  }
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {0, 636, 1, 1, 628, 1, 2, 628, 1};
    DBA_CHECK(grants_are(&r, 3, expect) && r.rounds == 4 && r.unused == 0, "excess rounds");
  }

  /* First LLID capped at K = 1000 (F(600000) is 34570), the next one left
     out and first next time with credit Gb = 4194176 */
  bm_dba_clear(&s);
  p.horizon = ST_H0 + 15625 - 1000;
  for (int i = 10; i < 12; i++) {
    bm_dba_set_registered(&s, i, 1);
    bm_dba_cfg_write(&s, i, rates(1, 32767, 32767));
    bm_dba_report_write(&s, i, 600000);
  }
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {10, 964, 1};
    DBA_CHECK(grants_are(&r, 1, expect) && r.capped && r.overload && s.start == 11 && s.credit[11] == 4194176,
              "first LLID capped");
  }

  /* A lone LLID capped leaves nothing out and is still an overload */
  bm_dba_clear(&s);
  bm_dba_set_registered(&s, 10, 1);
  bm_dba_cfg_write(&s, 10, rates(1, 32767, 32767));
  bm_dba_report_write(&s, 10, 600000);
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {10, 964, 1};
    DBA_CHECK(grants_are(&r, 1, expect) && r.capped && r.left_out == 0 && r.overload && s.start == 1,
              "lone LLID capped");
  }

  /* Split. One LLID at the largest rates and REPORT, F(gb) 240901, capped at
     K: 124964 TQ is sent as two of 62464. */
  bm_dba_clear(&s);
  p = default_params();
  p.cycle = 125000;
  bm_dba_set_registered(&s, 5, 1);
  bm_dba_cfg_write(&s, 5, rates(1, 32767, 32767));
  bm_dba_report_write(&s, 5, 0xFFFFFFFFu);
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {5, 62464, 0, 5, 62464, 1};
    DBA_CHECK(grants_are(&r, 2, expect) && r.splits == 1 && r.capped && r.overload, "split of a capped grant");
  }
  /* Gb 1280 (F 199) and the excess of K = 124999: 124963 TQ, pieces
     ceil(124927 / 2) and floor(124927 / 2) */
  bm_dba_cfg_write(&s, 5, rates(1, 32767, 10));
  p.cycle = 124999;
  p.now = 65536;
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {5, 62464, 0, 5, 62463, 1};
    DBA_CHECK(grants_are(&r, 2, expect) && r.splits == 1 && !r.capped && !r.overload && r.rounds == 1,
              "split of a grant with excess");
  }
  /* Grants of 65535, 65536 and 65537 TQ */
  bm_dba_cfg_write(&s, 5, rates(1, 32767, 32767));
  p.cycle = 65535 + 36;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 1 && r.req[0].len == 65535 && r.req[0].last, "grant of 65535 TQ");
  p.cycle = 65536 + 36;
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {5, 32750, 0, 5, 32750, 1};
    DBA_CHECK(grants_are(&r, 2, expect), "grant of 65536 TQ");
  }
  p.cycle = 65537 + 36;
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {5, 32751, 0, 5, 32750, 1};
    DBA_CHECK(grants_are(&r, 2, expect), "grant of 65537 TQ");
  }

  /* Zero capacity leaves every LLID out */
  bm_dba_clear(&s);
  p = default_params();
  p.horizon = ST_H0 + 62500;
  bm_dba_set_registered(&s, 3, 1);
  bm_dba_cfg_write(&s, 3, rates(1, 10, 10));
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 0 && r.overload && !r.capped && s.start == 3, "zero capacity");
}

static void selftest_tracker(void) {
  bm_dba_params_t p = default_params();
  p.cycle = 15625;

  /* Boundary 1000 from LLID 0: LLID 4 is read in cycle 1005. A REPORT taken
     in 1004 would be written in 1005, so it waits to 1006 and is left for
     the next pass; this pass polls LLID 4 for 89 TQ. */
  bm_dba_track_reset();
  bm_dba_track_registered(10, 4, 1);
  bm_dba_track_cfg(20, 4, rates(1, 100, 100));
  bm_dba_track_boundary(1000, &p);
  bm_dba_track_report(1004, 4, 500);
  bm_dba_track_observe(1500, 4, 89, 1);
  DBA_CHECK(bm_dba_track_close(1600, 0, 0) == 1 && bm_dba_track_stat(BM_DBA_STAT_RPT_WAITS) == 1,
            "REPORT meeting the read of its LLID");
  DBA_CHECK(bm_dba_track_report(1700, 9, 100) == 0 && bm_dba_track_stat(BM_DBA_STAT_RPT_DROP) == 1,
            "REPORT of an LLID not registered");

  /* From LLID 1, LLID 4 is read in 20004. A REPORT of 1000 taken in 20002
     is written in 20003, in time: T(1000) = 147. */
  p.now = 15625;
  bm_dba_track_boundary(20000, &p);
  bm_dba_track_report(20002, 4, 1000);
  bm_dba_track_observe(20500, 4, 147, 1);
  DBA_CHECK(bm_dba_track_close(20600, 0, 0) == 1, "REPORT written just before the read");

  /* From LLID 2: LLID 4 has 200 bytes (T = 101) but is deregistered after the
     boundary, so its request may be dropped. LLID 5, registered in the
     boundary cycle, is eligible and polled. */
  p.now = 31250;
  bm_dba_track_report(30000, 4, 200);
  bm_dba_track_cfg(30010, 5, rates(1, 10, 0));
  bm_dba_track_registered(40000, 5, 1);
  bm_dba_track_boundary(40000, &p);
  bm_dba_track_registered(40001, 4, 0);
  bm_dba_track_observe(40300, 5, 89, 1);
  DBA_CHECK(bm_dba_track_close(40600, 0, 0) == 1, "deregistration after the boundary");

  /* Next pass: only LLID 5 is eligible, and its poll falls due 152 units
     after its stamp (unit 15) */
  p.now = 31250 + 100 * 2048;
  DBA_CHECK(bm_dba_track_edge_capacity(&p, BM_DBA_EDGE_FIRST) == -1, "no demand before the poll is due");
  p.now = 31250 + 152 * 2048;
  DBA_CHECK(bm_dba_track_edge_capacity(&p, BM_DBA_EDGE_POLL) == 125 &&
                bm_dba_track_edge_capacity(&p, BM_DBA_EDGE_FIRST) == 125 &&
                bm_dba_track_edge_capacity(&p, BM_DBA_EDGE_WANTED) == 125,
            "capacity of a lone poll");
  DBA_CHECK(bm_dba_track_stat(BM_DBA_STAT_MISMATCHES) == 0, "tracker mismatches");
}

static void selftest_1g(void) {
  /* T1(0) at the reset overheads: 32 + 54 + 42, with FEC + 51 */
  DBA_CHECK(bm_dba_grant_tq_1g(0, 32, 54, 0) == 128, "T1(0) is %u", bm_dba_grant_tq_1g(0, 32, 54, 0));
  DBA_CHECK(bm_dba_grant_tq_1g(0, 32, 54, 1) == 137, "T1(0) with FEC is %u", bm_dba_grant_tq_1g(0, 32, 54, 1));
  /* An odd byte count takes its last TQ whole */
  DBA_CHECK(bm_dba_grant_tq_1g(1, 32, 54, 0) == 129 && bm_dba_grant_tq_1g(2, 32, 54, 0) == 129 &&
                bm_dba_grant_tq_1g(3, 32, 54, 0) == 130,
            "T1(1..3)");
  /* REGISTER_ACK and REPORT as a grant: R1 TQ past the overheads */
  DBA_CHECK(bm_dba_grant_tq_1g(84, 0, 0, 0) == 84 && bm_dba_grant_tq_1g(102, 0, 0, 1) == 102, "T1(R1) is R1");
  /* F1 of the largest wanted bytes at the largest 1G overheads, the figure
     of the interface specification */
  bm_dba_params_t p = default_params();
  p.laser_on_1g = 16383;
  p.sync_time_1g = 16383;
  p.laser_off_1g = 65535;
  p.guard = 65535;
  DBA_CHECK(bm_dba_footprint_1g(4194176, &p, 1) == 2260975, "largest F1 is %llu",
            (unsigned long long)bm_dba_footprint_1g(4194176, &p, 1));

  bm_dba_state_t s;
  bm_dba_result_t r;
  p = default_params();
  p.cycle = 15625;
  p.laser_on_1g = 32;
  p.sync_time_1g = 54;
  p.laser_off_1g = 20;

  /* LLID 0 10G with 1000 bytes, LLID 1 1G with FEC and 1000 line bytes,
     LLID 2 1G without FEC polled. T(1000) 147, T1(1000) 86 + 551, T1(0) 128. */
  bm_dba_clear(&s);
  for (int i = 0; i < 3; i++) bm_dba_set_registered(&s, i, 1);
  bm_dba_set_rate(&s, 1, 1, 1);
  bm_dba_set_rate(&s, 2, 1, 0);
  bm_dba_cfg_write(&s, 0, rates(1, 100, 100));
  bm_dba_cfg_write(&s, 1, rates(1, 100, 100));
  bm_dba_cfg_write(&s, 2, rates(1, 100, 100));
  bm_dba_report_write(&s, 0, 1000);
  bm_dba_report_write(&s, 1, 1000);
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {0, 147, 1, 1, 637, 1, 2, 128, 1};
    DBA_CHECK(grants_are(&r, 3, expect) && !r.overload && r.served_1g == 2, "1G and 10G grants");
    /* Footprints 183 + 661 + 152 */
    DBA_CHECK(r.unused == 15625 - 183 - 661 - 152, "1G footprints charged with OG1, %lld left",
              (long long)r.unused);
  }

  /* A 1G LLID at the largest rates alone: capped at K = 125000 and split
     with OG1 = 24, 124976 TQ as 62476 and 62476 */
  bm_dba_clear(&s);
  p.cycle = 125000;
  bm_dba_set_registered(&s, 9, 1);
  bm_dba_set_rate(&s, 9, 1, 0);
  bm_dba_cfg_write(&s, 9, rates(1, 32767, 32767));
  bm_dba_report_write(&s, 9, 0xFFFFFFFFu);
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {9, 62476, 0, 9, 62476, 1};
    DBA_CHECK(grants_are(&r, 2, expect) && r.capped && r.splits_1g == 1 && r.held_1g == 1, "split 1G grant");
  }

  /* Its F1(gb) of 2,097,240 TQ is 88 modulo 2^19, which would fit. Behind a
     10G poll it is left out. */
  bm_dba_clear(&s);
  p.now = 0;
  bm_dba_set_registered(&s, 0, 1);
  bm_dba_cfg_write(&s, 0, rates(1, 10, 0));
  bm_dba_set_registered(&s, 1, 1);
  bm_dba_set_rate(&s, 1, 1, 0);
  bm_dba_cfg_write(&s, 1, rates(1, 32767, 32767));
  bm_dba_report_write(&s, 1, 4194176);
  DBA_CHECK(bm_dba_footprint_1g(4194176, &p, 0) == 2097240, "F1 of the largest maximum rate");
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {0, 89, 1};
    DBA_CHECK(grants_are(&r, 1, expect) && r.overload && r.left_out == 1 && s.start == 1,
              "1G LLID past the 19-bit footprint left out");
  }

  /* First in the next pass, with no room for even F1(0) = 152, it is left out again */
  p.horizon = ST_H0 + 125000 - 151;
  bm_dba_pass(&s, &p, &r);
  DBA_CHECK(r.nreq == 0 && r.overload && !r.capped, "K below F1(0)");
  p.horizon = ST_H0 + 125000 - 152;
  bm_dba_pass(&s, &p, &r);
  {
    const int expect[] = {1, 128, 1};
    DBA_CHECK(grants_are(&r, 1, expect) && r.capped, "K equal to F1(0)");
  }
}

int bm_dba_selftest(void) {
  st_failures = st_checks = 0;
  selftest_arithmetic();
  selftest_passes();
  selftest_1g();
  selftest_tracker();
  bm_dba_track_reset();
  trk.mismatches = 0;
  trk.rpt_late = 0;
  trk.rpt_waits = 0;
  trk.rpt_cleared = 0;
  printf("allocation model self-test: %d checks passed, %d failed\n", st_checks - st_failures, st_failures);
  return st_failures;
}
