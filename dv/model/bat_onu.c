#include <stdlib.h>
#include <string.h>

#include "bat_line.h"

#define PENDING_MAX 16
#define QUEUE_MAX 4096
#define REPORT_BLOCKS 10 /* 8 + 64 bytes and the /T/ block */

enum { GRANT_UNICAST = 0, GRANT_DISCOVERY = 1 };

typedef struct {
  uint32_t start; /* ONU time */
  uint16_t len;
  int kind;
  int link;
} pending_t;

typedef struct {
  int state;
  uint64_t mac;
  int llid;
  int64_t last_gate; /* ONU line bit */
  int queue[QUEUE_MAX];
  int head, tail;
  int dereg_request;
  int wrong_llid; /* client frames still to send with another LLID */
  int fec;        /* a 1G link registered with FEC */
} link_t;

typedef struct {
  bm_onu_cfg_t cfg;
  int laser_on, laser_off, sync_time;
  int nlinks;
  link_t link[BM_MAX_LINKS];
  int have_clock;
  int64_t anchor_bits;
  uint32_t anchor_tq;
  pending_t pending[PENDING_MAX * BM_MAX_LINKS];
  int npending;
  int64_t busy_until;
  int overrun_tq; /* TQ sent past the end of every unicast grant */
  int64_t early_bits; /* grants are built this much ahead of their start */
  int report_last;    /* a 1G REPORT goes after the client frames of its burst */
  uint64_t rng;
  int count[BM_ONU_CNT_N];
} onu_t;

static onu_t onus[BM_MAX_ONUS];
static int onu_count;
static uint64_t model_rng;

static bm_burst_t *bursts;
static int burst_count, burst_cap;

/* BURSTS */

const bm_burst_t *bm_burst(int id) { return (id >= 0 && id < burst_count) ? &bursts[id] : NULL; }

bm_burst_t *bm_burst_mut(int id) { return (id >= 0 && id < burst_count) ? &bursts[id] : NULL; }

/* Room for count client frames */
static void burst_reserve(bm_burst_t *b, int count) {
  if (count <= b->frame_cap) return;
  b->frame_ids = (int *)realloc(b->frame_ids, sizeof(int) * (size_t)count);
  b->frame_wrong_llid = (uint8_t *)realloc(b->frame_wrong_llid, (size_t)count);
  memset(b->frame_wrong_llid + b->frame_cap, 0, (size_t)(count - b->frame_cap));
  b->frame_cap = count;
}

static void burst_lists_free(bm_burst_t *b) {
  free(b->frame_ids);
  free(b->frame_wrong_llid);
  b->frame_ids = NULL;
  b->frame_wrong_llid = NULL;
  b->frame_cap = 0;
}

/* The burst just started is given up */
static void burst_drop_last(void) {
  burst_lists_free(&bursts[burst_count - 1]);
  bm_burst1g_release(&bursts[burst_count - 1]);
  burst_count--;
}

void bm_burst_release(int id) {
  if (id < 0 || id >= burst_count) return;
  free(bursts[id].line);
  bursts[id].line = NULL;
  free(bursts[id].plain_10g);
  bursts[id].plain_10g = NULL;
  bm_burst1g_release(&bursts[id]);
  burst_lists_free(&bursts[id]);
}

/* The burst goes out without its end delimiter, so the laser goes off after
   its last parity block */
void bm_burst_drop_ebd(int id) {
  bm_burst_t *b = bm_burst_mut(id);
  if (!b || b->placed || b->bits < b->bd_offset + 2 * 66) return;
  b->bits -= 66;
}

void bm_burst_corrupt(int id, int64_t bit) {
  bm_burst_t *b = bm_burst_mut(id);
  if (!b || !b->line || bit < 0 || bit >= (b->rate_1g ? b->ui : b->bits)) return;
  b->line[bit / 8] ^= (uint8_t)(1u << (bit % 8));
}

static void render10g(bm_burst_t *b);

int bm_burst_block_set(int id, int index, int sh, uint64_t pl) {
  bm_burst_t *b = bm_burst_mut(id);
  if (!b || b->placed || b->rate_1g || !b->plain_10g || index < 0 || index >= b->data_blocks) return 0;
  int64_t bits = b->bits;
  b->plain_10g[index].sh = (uint8_t)sh;
  b->plain_10g[index].pl = pl;
  render10g(b);
  b->bits = bits;
  return 1;
}

int bm_burst_block(int id, int index, bm_blk_t *blk) {
  const bm_burst_t *b = bm_burst(id);
  if (!b || b->rate_1g || !b->plain_10g || index < 0 || index >= b->data_blocks) return 0;
  *blk = b->plain_10g[index];
  return 1;
}

static bm_burst_t *burst_new(int *id) {
  if (burst_count == burst_cap) {
    burst_cap = burst_cap ? 2 * burst_cap : 1024;
    bursts = (bm_burst_t *)realloc(bursts, sizeof(bm_burst_t) * (size_t)burst_cap);
  }
  *id = burst_count;
  bm_burst_t *b = &bursts[burst_count++];
  memset(b, 0, sizeof *b);
  return b;
}

/* ONU CLOCK */

static int64_t bits_of(const onu_t *o, uint32_t tq) {
  return o->anchor_bits + (int64_t)(int32_t)(tq - o->anchor_tq) * BM_BITS_PER_TQ;
}

static void clock_set(onu_t *o, int64_t t, uint32_t ts) {
  o->have_clock = 1;
  o->anchor_bits = t;
  o->anchor_tq = ts;
}

int bm_onu_clock(int onu, int64_t t, uint32_t *tq, int *bits) {
  if (onu < 0 || onu >= onu_count || !onus[onu].have_clock) return 0;
  const onu_t *o = &onus[onu];
  int64_t delta = t - o->anchor_bits;
  int64_t whole = delta >= 0 ? delta / BM_BITS_PER_TQ : -((-delta + BM_BITS_PER_TQ - 1) / BM_BITS_PER_TQ);
  *tq = o->anchor_tq + (uint32_t)whole;
  *bits = (int)(delta - whole * BM_BITS_PER_TQ);
  return 1;
}

/* SET-UP */

void bm_onu_reset(uint64_t seed) {
  for (int i = 0; i < burst_count; i++) {
    free(bursts[i].line);
    bm_burst1g_release(&bursts[i]);
    burst_lists_free(&bursts[i]);
  }
  burst_count = 0;
  onu_count = 0;
  model_rng = seed;
  bm_us_reset();
}

static void apply_cfg(onu_t *o, const bm_onu_cfg_t *cfg) {
  o->cfg = *cfg;
  o->cfg.rate_1g = cfg->rate_1g != 0;
  o->cfg.fec_capable = cfg->fec_capable != 0;
  if (o->cfg.pending_max <= 0 || o->cfg.pending_max > PENDING_MAX) o->cfg.pending_max = PENDING_MAX;
  o->laser_on = cfg->laser_on;
  o->laser_off = cfg->laser_off;
  o->sync_time = cfg->sync_time;
}

int bm_onu_add(uint64_t mac0, int links, const bm_onu_cfg_t *cfg) {
  if (onu_count == BM_MAX_ONUS) return -1;
  onu_t *o = &onus[onu_count];
  memset(o, 0, sizeof *o);
  apply_cfg(o, cfg);
  o->nlinks = links < 1 ? 1 : links > BM_MAX_LINKS ? BM_MAX_LINKS : links;
  for (int l = 0; l < o->nlinks; l++) {
    o->link[l].mac = mac0 + (uint64_t)l;
    o->link[l].llid = -1;
  }
  o->rng = bm_rand(&model_rng);
  return onu_count++;
}

/* The rate and the FEC ability belong to the ONU and stay */
void bm_onu_set_cfg(int onu, const bm_onu_cfg_t *cfg) {
  if (onu < 0 || onu >= onu_count) return;
  bm_onu_cfg_t kept = *cfg;
  kept.rate_1g = onus[onu].cfg.rate_1g;
  kept.fec_capable = onus[onu].cfg.fec_capable;
  apply_cfg(&onus[onu], &kept);
}

int bm_onu_rate_1g(int onu) { return onu >= 0 && onu < onu_count ? onus[onu].cfg.rate_1g : 0; }

int bm_onu_link_fec(int onu, int link) {
  if (onu < 0 || onu >= onu_count || link < 0 || link >= onus[onu].nlinks) return 0;
  return onus[onu].link[link].fec;
}

/* PENDING GRANTS */

static void pending_drop_link(onu_t *o, int link) {
  int kept = 0;
  for (int i = 0; i < o->npending; i++)
    if (o->pending[i].link != link) o->pending[kept++] = o->pending[i];
  o->npending = kept;
}

static int pending_for_link(const onu_t *o, int link) {
  int n = 0;
  for (int i = 0; i < o->npending; i++) n += o->pending[i].link == link;
  return n;
}

static void pending_insert(onu_t *o, pending_t p) {
  if (pending_for_link(o, p.link) >= o->cfg.pending_max) {
    o->count[BM_ONU_CNT_GRANT_DROP]++;
    return;
  }
  int i = o->npending;
  while (i > 0 && (int32_t)(o->pending[i - 1].start - p.start) > 0) {
    o->pending[i] = o->pending[i - 1];
    i--;
  }
  o->pending[i] = p;
  o->npending++;
}

static void link_drop(onu_t *o, int l) {
  o->link[l].state = BM_LINK_UNREG;
  o->link[l].llid = -1;
  o->link[l].fec = 0;
  o->link[l].dereg_request = 0;
  pending_drop_link(o, l);
}

/* DOWNSTREAM MPCP */

static uint32_t be32(const uint8_t *p) {
  return (uint32_t)p[0] << 24 | (uint32_t)p[1] << 16 | (uint32_t)p[2] << 8 | p[3];
}

static uint16_t be16(const uint8_t *p) { return (uint16_t)(p[0] << 8 | p[1]); }

static uint64_t mac_of(const uint8_t *p) {
  uint64_t mac = 0;
  for (int i = 0; i < 6; i++) mac = mac << 8 | p[i];
  return mac;
}

static int report_burst_tq(const onu_t *o) {
  if (o->cfg.rate_1g) return o->laser_on + o->sync_time + bm_line1g_groups(64, o->link[0].fec) / 2;
  return bm_grant_tq(bm_report_blocks(0), o->laser_on, o->sync_time);
}

static void rx_gate(onu_t *o, int64_t t, uint16_t llid, const uint8_t *f) {
  uint32_t ts = be32(f + 16);
  int flags = f[20];
  int count = flags & 7;
  int disc = (flags >> 3) & 1;

  if (llid == BM_LLID_BCAST) {
    if (!disc || count != 1) {
      o->count[BM_ONU_CNT_BAD_GATE]++;
      return;
    }
    clock_set(o, t, ts);
    uint32_t start = be32(f + 21);
    int len = be16(f + 25);
    int sync_time = be16(f + 27);
    int link = -1;
    for (int l = 0; l < o->nlinks && link < 0; l++)
      if (o->link[l].state == BM_LINK_UNREG) link = l;
    if (link < 0) return;
    /* Only discovery windows of its own rate */
    if (((flags >> 4) & 1) != o->cfg.rate_1g) return;
    for (int i = 0; i < o->npending; i++)
      if (o->pending[i].kind == GRANT_DISCOVERY) return;
    if ((int)bm_rand_range(&o->rng, 0, 999) >= o->cfg.disc_permille) return;
    int need = o->cfg.rate_1g ? o->laser_on + sync_time + bm_line1g_groups(64, o->cfg.fec_capable) / 2
                              : bm_grant_tq(bm_report_blocks(0), o->laser_on, sync_time);
    if (need > len) return;
    pending_t p;
    p.start = start + bm_rand_range(&o->rng, 0, (uint32_t)(len - need));
    p.len = (uint16_t)need;
    p.kind = GRANT_DISCOVERY;
    p.link = link;
    o->sync_time = sync_time;
    pending_insert(o, p);
    return;
  }

  int link = -1;
  for (int l = 0; l < o->nlinks; l++)
    if (o->link[l].state != BM_LINK_UNREG && o->link[l].llid == llid) link = l;
  if (link < 0) return;
  o->count[BM_ONU_CNT_GATE_RX]++;
  if (disc || count < 1 || count > 4) {
    o->count[BM_ONU_CNT_BAD_GATE]++;
    return;
  }
  clock_set(o, t, ts);
  o->link[link].last_gate = t;
  for (int g = 0; g < count; g++) {
    pending_t p;
    p.start = be32(f + 21 + 6 * g);
    p.len = be16(f + 25 + 6 * g);
    p.kind = GRANT_UNICAST;
    p.link = link;
    pending_insert(o, p);
  }
}

static void rx_register(onu_t *o, int64_t t, const uint8_t *f) {
  uint64_t da = mac_of(f);
  int link = -1;
  for (int l = 0; l < o->nlinks; l++)
    if (o->link[l].mac == da) link = l;
  if (link < 0) return;
  clock_set(o, t, be32(f + 16));
  int port = be16(f + 20);
  int flags = f[22];
  link_t *k = &o->link[link];

  if (flags & 0x04) {
    o->count[BM_ONU_CNT_DENY_RX]++;
    return;
  }
  if (flags & 0x02) {
    o->count[BM_ONU_CNT_DEREG_RX]++;
    link_drop(o, link);
    return;
  }
  if (flags & 0x01) {
    o->count[BM_ONU_CNT_REG_RX]++;
    pending_drop_link(o, link);
    k->state = BM_LINK_REGISTERING;
    k->llid = port;
    k->last_gate = t;
    o->sync_time = be16(f + 23);
    o->laser_on = be16(f + 26);
    o->laser_off = be16(f + 28);
    k->fec = o->cfg.rate_1g && (f[30] & 0x01);
  }
}

void bm_onu_rx(int onu, int64_t t, uint16_t llid, const uint8_t frame[60]) {
  if (onu < 0 || onu >= onu_count) return;
  onu_t *o = &onus[onu];
  if (frame[12] != 0x88 || frame[13] != 0x08) return;
  uint16_t opcode = be16(frame + 14);
  if (opcode == BM_OPC_GATE)
    rx_gate(o, t, llid, frame);
  else if (opcode == BM_OPC_REGISTER && llid == BM_LLID_BCAST)
    rx_register(o, t, frame);
}

/* UPSTREAM BURSTS */

typedef struct {
  uint8_t kind[8];
  uint8_t byte[8];
  int fill;
  bm_blk_t *blocks;
  int count;
  int max;
} encoder_t;

static void enc_char(encoder_t *e, uint8_t kind, uint8_t byte) {
  e->kind[e->fill] = kind;
  e->byte[e->fill] = byte;
  if (++e->fill == 8) {
    if (e->count < e->max) bm_encode_block(e->kind, e->byte, &e->blocks[e->count++]);
    e->fill = 0;
  }
}

static void enc_frame(encoder_t *e, uint16_t llid, const uint8_t *data, int len) {
  uint8_t fcs_bytes[4];
  uint32_t fcs = bm_crc32(data, (size_t)len);
  for (int i = 0; i < 4; i++) fcs_bytes[i] = (uint8_t)(fcs >> (8 * i));
  enc_char(e, BM_CH_START, 0xFB);
  enc_char(e, BM_CH_DATA, 0x55);
  enc_char(e, BM_CH_DATA, 0xD5);
  enc_char(e, BM_CH_DATA, 0x55);
  enc_char(e, BM_CH_DATA, 0x55);
  enc_char(e, BM_CH_DATA, (uint8_t)(llid >> 8));
  enc_char(e, BM_CH_DATA, (uint8_t)llid);
  enc_char(e, BM_CH_DATA, bm_preamble_crc8(llid));
  for (int i = 0; i < len; i++) enc_char(e, BM_CH_DATA, data[i]);
  for (int i = 0; i < 4; i++) enc_char(e, BM_CH_DATA, fcs_bytes[i]);
  enc_char(e, BM_CH_TERM, 0xFD);
  while (e->fill) enc_char(e, BM_CH_IDLE, 0x07);
}

/* Blocks one frame of len bytes (FCS excluded) takes from a block boundary */
static int frame_blocks(int len) { return (8 + len + 4 + 1 + 7) / 8; }

static uint32_t queued_bytes(const link_t *k) {
  uint32_t bytes = 0;
  for (int i = k->head; i != k->tail; i = (i + 1) % QUEUE_MAX)
    bytes += (uint32_t)bm_frame_len(k->queue[i]) + 4 + 20;
  return bytes;
}

/* Line bytes of the waiting frames at 1.25 Gb/s */
static uint32_t queued_line_bytes(const link_t *k) {
  uint32_t bytes = 0;
  for (int i = k->head; i != k->tail; i = (i + 1) % QUEUE_MAX)
    bytes += (uint32_t)bm_line1g_groups(bm_frame_len(k->queue[i]) + 4, k->fec);
  return bytes;
}

static void add_client_frames_1g(bm_burst_t *b) {
  for (int i = 0; i < b->nframes; i++) {
    uint16_t llid = b->frame_wrong_llid[i] ? (uint16_t)((b->llid + 1) & 0xFF) : b->llid;
    bm_burst1g_add(b, llid, bm_frame_data(b->frame_ids[i]), bm_frame_len(b->frame_ids[i]), b->fec);
  }
}

/* A REPORT sent last still comes first in the frame lookups, which take MPCP
   frames first whatever the line order */
static void mpcp_first_1g(bm_burst_t *b) {
  int total = b->nframes_1g, clients = total - b->nmpcp;
  int *start = (int *)malloc(sizeof(int) * (size_t)total);
  int *len = (int *)malloc(sizeof(int) * (size_t)total);
  uint8_t *fec = (uint8_t *)malloc((size_t)total);
  for (int i = 0; i < total; i++) {
    int from = (i + clients) % total;
    start[i] = b->frame_start[from];
    len[i] = b->frame_len[from];
    fec[i] = b->frame_fec[from];
  }
  memcpy(b->frame_start, start, sizeof(int) * (size_t)total);
  memcpy(b->frame_len, len, sizeof(int) * (size_t)total);
  memcpy(b->frame_fec, fec, (size_t)total);
  free(start);
  free(len);
  free(fec);
}

static int build_burst_1g(onu_t *o, const pending_t *p, int64_t start_bits) {
  link_t *k = &o->link[p->link];
  int id;
  bm_burst_t *b = burst_new(&id);
  b->onu = (int)(o - onus);
  b->link = p->link;
  b->disc = p->kind == GRANT_DISCOVERY;
  b->grant_tq = p->len;
  b->grant_start = p->start;
  b->onu_start = start_bits;
  b->ts = p->start + (uint32_t)(o->laser_on + o->sync_time);
  b->llid = b->disc ? BM_LLID_BCAST : (uint16_t)k->llid;
  b->report_bytes = -1;
  b->fec = b->disc ? o->cfg.fec_capable : k->fec;

  int sized_tq = p->len + (b->disc ? 0 : o->overrun_tq);
  int max_groups = 2 * (sized_tq - o->laser_on - o->sync_time);
  int mpcp_groups = bm_line1g_groups(64, b->fec);
  int used = 0;
  int kinds[3];
  int nmpcp = 0;

  /* MPCP frames first, then the REPORT */
  if (b->disc || k->dereg_request) {
    kinds[nmpcp++] = BM_OPC_REG_REQ;
    used += mpcp_groups;
  } else if (k->state == BM_LINK_REGISTERING) {
    kinds[nmpcp++] = BM_OPC_REG_ACK;
    used += mpcp_groups;
  }
  int registered_after = !b->disc && !k->dereg_request &&
                         (k->state == BM_LINK_REGISTERED || k->state == BM_LINK_REGISTERING);
  int with_report = registered_after && used + mpcp_groups <= max_groups;
  if (with_report) {
    kinds[nmpcp++] = BM_OPC_REPORT;
    used += mpcp_groups;
  }
  if (used > max_groups || used == 0) {
    burst_drop_last();
    o->count[BM_ONU_CNT_GRANT_LATE]++;
    return -1;
  }

  /* Client frames that fit, in queue order */
  if (with_report) {
    while (k->head != k->tail && b->nframes < BM_FRAMES_1G - 4) {
      int groups = bm_line1g_groups(bm_frame_len(k->queue[k->head]) + 4, b->fec);
      if (b->nframes == b->frame_cap) burst_reserve(b, 2 * b->frame_cap + 16);
      if (used + groups > max_groups) break;
      used += groups;
      if (k->wrong_llid > 0) {
        k->wrong_llid--;
        b->frame_wrong_llid[b->nframes] = 1;
      }
      b->frame_ids[b->nframes++] = k->queue[k->head];
      k->head = (k->head + 1) % QUEUE_MAX;
    }
  }

  /* Every MPCPDU carries the ONU time at its own start */
  bm_burst1g_begin(b, o->laser_on, o->sync_time);
  int report_last = o->report_last && nmpcp == 1 && kinds[0] == BM_OPC_REPORT;
  int client_groups = 0;
  if (report_last) {
    for (int i = 0; i < b->nframes; i++) client_groups += bm_line1g_groups(bm_frame_len(b->frame_ids[i]) + 4, b->fec);
    add_client_frames_1g(b);
  }
  uint8_t fields[8], frame[60];
  for (int i = 0; i < nmpcp; i++) {
    uint32_t ts = b->ts + (uint32_t)((client_groups + i * mpcp_groups) / 2);
    int n = 0;
    if (kinds[i] == BM_OPC_REG_REQ) {
      fields[n++] = k->dereg_request ? 0x03 : 0x01;
      fields[n++] = (uint8_t)o->cfg.pending_max;
      o->count[BM_ONU_CNT_DISC_SENT] += b->disc;
    } else if (kinds[i] == BM_OPC_REG_ACK) {
      fields[n++] = 0x01;
      fields[n++] = (uint8_t)(k->llid >> 8);
      fields[n++] = (uint8_t)k->llid;
      fields[n++] = (uint8_t)(o->sync_time >> 8);
      fields[n++] = (uint8_t)o->sync_time;
      k->state = BM_LINK_REGISTERED;
      o->count[BM_ONU_CNT_ACK_SENT]++;
    } else {
      uint32_t queued = queued_line_bytes(k);
      fields[n++] = 1;
      fields[n++] = 0x01;
      for (int j = 0; j < 4; j++) fields[n++] = (uint8_t)(queued >> (8 * (3 - j)));
      b->report_bytes = queued;
      o->count[BM_ONU_CNT_REPORT_SENT]++;
    }
    bm_mpcp_build(frame, k->mac, (uint16_t)kinds[i], ts, fields, n);
    b->mpcp_kind[i] = kinds[i];
    b->frame_ts[i] = ts;
    bm_burst1g_add(b, b->llid, frame, 60, b->fec);
  }
  b->nmpcp = nmpcp;
  if (k->dereg_request && !b->disc) link_drop(o, p->link);
  if (report_last) mpcp_first_1g(b);
  else add_client_frames_1g(b);
  bm_burst1g_render(b);
  b->data_blocks = 0;
  o->busy_until = start_bits + b->bits + (int64_t)o->laser_off * BM_BITS_PER_TQ;
  return id;
}

/* Line bits of a 10G burst from its data blocks: sync pattern from laser on,
   delimiter, scrambled codewords, end delimiter */
static void render10g(bm_burst_t *b) {
  int used = b->data_blocks;
  bm_blk_t *blocks = (bm_blk_t *)calloc((size_t)used + 1, sizeof(bm_blk_t));
  memcpy(blocks, b->plain_10g, sizeof(bm_blk_t) * (size_t)used);
  uint64_t scrambler = b->seed_10g;
  for (int i = 0; i < used; i++) blocks[i].pl = bm_scramble(&scrambler, blocks[i].pl);

  int codewords = (used + BM_CW_DATA - 1) / BM_CW_DATA;
  int64_t pre = b->bd_offset;
  int64_t line_blocks = used + BM_CW_PAR * codewords + 2;
  b->bits = pre + 66 * line_blocks;
  free(b->line);
  b->line = (uint8_t *)calloc((size_t)(b->bits / 8 + 16), 1);
  for (int64_t i = 0; i < pre; i++)
    if (((pre - i) & 1) == 0) b->line[i / 8] |= (uint8_t)(1u << (i % 8));
  int64_t pos = pre;
  bm_bits_put(b->line, pos, 0xE99C7E50ull | (uint64_t)0x522BAA45 << 32, 64);
  bm_bits_put(b->line, pos + 64, 0x3, 2);
  pos += 66;
  for (int c = 0; c < codewords; c++) {
    int first = c * BM_CW_DATA;
    int k_blocks = used - first < BM_CW_DATA ? used - first : BM_CW_DATA;
    bm_blk_t par[BM_CW_PAR];
    bm_cw_encode(blocks + first, k_blocks, par);
    for (int i = 0; i < k_blocks; i++, pos += 66) {
      bm_bits_put(b->line, pos, blocks[first + i].sh, 2);
      bm_bits_put(b->line, pos + 2, blocks[first + i].pl, 64);
    }
    for (int q = 0; q < BM_CW_PAR; q++, pos += 66) {
      bm_bits_put(b->line, pos, par[q].sh, 2);
      bm_bits_put(b->line, pos + 2, par[q].pl, 64);
    }
  }
  bm_bits_put(b->line, pos, 0x79BB167CA406ull | (uint64_t)0x2CE3 << 48, 64);
  bm_bits_put(b->line, pos + 64, 0x2, 2);
  free(blocks);
}

static int build_burst(onu_t *o, const pending_t *p, int64_t start_bits) {
  if (o->cfg.rate_1g) return build_burst_1g(o, p, start_bits);
  link_t *k = &o->link[p->link];
  int id;
  bm_burst_t *b = burst_new(&id);
  b->onu = (int)(o - onus);
  b->link = p->link;
  b->disc = p->kind == GRANT_DISCOVERY;
  b->grant_tq = p->len;
  b->grant_start = p->start;
  b->onu_start = start_bits;
  b->ts = p->start + (uint32_t)(o->laser_on + o->sync_time);
  b->llid = b->disc ? BM_LLID_BCAST : (uint16_t)k->llid;
  b->report_bytes = -1;

  int sized_tq = p->len + (b->disc ? 0 : o->overrun_tq);
  int max_blocks = bm_max_data_blocks(sized_tq, o->laser_on, o->sync_time);
  uint8_t mpcp[3][60];
  int nmpcp = 0, used = 0;
  uint8_t fields[8];

  /* MPCP frames first */
  if (b->disc || k->dereg_request) {
    fields[0] = k->dereg_request ? 0x03 : 0x01;
    fields[1] = (uint8_t)o->cfg.pending_max;
    bm_mpcp_build(mpcp[nmpcp], k->mac, BM_OPC_REG_REQ, b->ts, fields, 2);
    b->mpcp_kind[nmpcp++] = BM_OPC_REG_REQ;
    used += REPORT_BLOCKS;
    if (k->dereg_request && !b->disc) link_drop(o, p->link);
    o->count[BM_ONU_CNT_DISC_SENT] += b->disc;
  } else if (k->state == BM_LINK_REGISTERING) {
    fields[0] = 0x01;
    fields[1] = (uint8_t)(k->llid >> 8);
    fields[2] = (uint8_t)k->llid;
    fields[3] = (uint8_t)(o->sync_time >> 8);
    fields[4] = (uint8_t)o->sync_time;
    bm_mpcp_build(mpcp[nmpcp], k->mac, BM_OPC_REG_ACK, b->ts, fields, 5);
    b->mpcp_kind[nmpcp++] = BM_OPC_REG_ACK;
    used += REPORT_BLOCKS;
    k->state = BM_LINK_REGISTERED;
    o->count[BM_ONU_CNT_ACK_SENT]++;
  }

  int with_report = !b->disc && k->state == BM_LINK_REGISTERED && used + REPORT_BLOCKS <= max_blocks;
  if (with_report) used += REPORT_BLOCKS;
  if (used > max_blocks || used == 0) {
    burst_drop_last();
    o->count[BM_ONU_CNT_GRANT_LATE]++;
    return -1;
  }

  /* Client frames that fit, in queue order */
  burst_reserve(b, BM_FRAMES_10G);
  if (with_report) {
    while (k->head != k->tail && b->nframes < BM_FRAMES_10G) {
      int blocks = frame_blocks(bm_frame_len(k->queue[k->head]));
      if (used + blocks > max_blocks) break;
      used += blocks;
      if (k->wrong_llid > 0) {
        k->wrong_llid--;
        b->frame_wrong_llid[b->nframes] = 1;
      }
      b->frame_ids[b->nframes++] = k->queue[k->head];
      k->head = (k->head + 1) % QUEUE_MAX;
    }
    uint32_t queued = queued_bytes(k);
    fields[0] = 1;
    fields[1] = 0x01;
    for (int i = 0; i < 4; i++) fields[2 + i] = (uint8_t)(queued >> (8 * (3 - i)));
    bm_mpcp_build(mpcp[nmpcp], k->mac, BM_OPC_REPORT, b->ts, fields, 6);
    b->report_bytes = queued;
    b->mpcp_kind[nmpcp++] = BM_OPC_REPORT;
    o->count[BM_ONU_CNT_REPORT_SENT]++;
  }
  b->nmpcp = nmpcp;
  b->data_blocks = used;

  /* Data blocks before scrambling */
  bm_blk_t *blocks = (bm_blk_t *)calloc((size_t)used + 1, sizeof(bm_blk_t));
  encoder_t enc;
  memset(&enc, 0, sizeof enc);
  enc.blocks = blocks;
  enc.max = used;
  for (int i = 0; i < nmpcp; i++) enc_frame(&enc, b->llid, mpcp[i], 60);
  for (int i = 0; i < b->nframes; i++) {
    uint16_t llid = b->frame_wrong_llid[i] ? (uint16_t)((b->llid + 1) & 0xFF) : b->llid;
    enc_frame(&enc, llid, bm_frame_data(b->frame_ids[i]), bm_frame_len(b->frame_ids[i]));
  }
  uint8_t idle_kind[8], idle_byte[8];
  memset(idle_kind, BM_CH_IDLE, 8);
  memset(idle_byte, 0x07, 8);
  while (enc.count < used) bm_encode_block(idle_kind, idle_byte, &blocks[enc.count++]);
  b->plain_10g = blocks;
  b->seed_10g = o->cfg.seed & ((1ull << 58) - 1);
  b->bd_offset = (int64_t)(o->laser_on + o->sync_time) * BM_BITS_PER_TQ;
  render10g(b);
  o->busy_until = start_bits + b->bits + (int64_t)o->laser_off * BM_BITS_PER_TQ;
  return id;
}

/* EVENTS */

int64_t bm_onu_due(int onu) {
  if (onu < 0 || onu >= onu_count) return INT64_MAX;
  const onu_t *o = &onus[onu];
  if (!o->have_clock) return INT64_MAX;
  int64_t due = INT64_MAX;
  if (o->npending) due = bits_of(o, o->pending[0].start) - o->early_bits;
  for (int l = 0; l < o->nlinks; l++) {
    if (o->link[l].state == BM_LINK_UNREG) continue;
    int64_t limit = o->link[l].last_gate + (int64_t)o->cfg.timeout * BM_BITS_PER_TQ;
    if (limit < due) due = limit;
  }
  return due;
}

int bm_onu_fire(int onu, int64_t t, int64_t *start) {
  if (onu < 0 || onu >= onu_count) return -1;
  onu_t *o = &onus[onu];
  *start = 0;

  /* MPCP timeout */
  for (int l = 0; l < o->nlinks; l++) {
    if (o->link[l].state == BM_LINK_UNREG) continue;
    if (o->link[l].last_gate + (int64_t)o->cfg.timeout * BM_BITS_PER_TQ <= t) {
      o->count[BM_ONU_CNT_TIMEOUT]++;
      link_drop(o, l);
    }
  }

  while (o->npending) {
    pending_t p = o->pending[0];
    int64_t begin = bits_of(o, p.start);
    if (begin > t + BM_ONU_LOOKAHEAD + o->early_bits) return -1;
    memmove(o->pending, o->pending + 1, sizeof(pending_t) * (size_t)(o->npending - 1));
    o->npending--;
    if (begin < t) {
      o->count[BM_ONU_CNT_GRANT_LATE]++;
      continue;
    }
    link_t *k = &o->link[p.link];
    if (p.kind == GRANT_UNICAST && k->state == BM_LINK_UNREG) continue;
    if (p.kind == GRANT_DISCOVERY && k->state != BM_LINK_UNREG) continue;
    int id = build_burst(o, &p, begin);
    if (id < 0) continue;
    *start = begin;
    return id;
  }
  return -1;
}

/* CLIENT QUEUES AND STATUS */

int bm_onu_enqueue(int onu, int link, int frame_id) {
  if (onu < 0 || onu >= onu_count || link < 0 || link >= onus[onu].nlinks) return 0;
  link_t *k = &onus[onu].link[link];
  int next = (k->tail + 1) % QUEUE_MAX;
  if (next == k->head) return 0;
  k->queue[k->tail] = frame_id;
  k->tail = next;
  return 1;
}

static link_t *link_at(int onu, int link) {
  if (onu < 0 || onu >= onu_count || link < 0 || link >= onus[onu].nlinks) return NULL;
  return &onus[onu].link[link];
}

int bm_onu_link_state(int onu, int link) {
  link_t *k = link_at(onu, link);
  return k ? k->state : -1;
}

int bm_onu_link_llid(int onu, int link) {
  link_t *k = link_at(onu, link);
  return k && k->state != BM_LINK_UNREG ? k->llid : -1;
}

uint64_t bm_onu_link_mac(int onu, int link) {
  link_t *k = link_at(onu, link);
  return k ? k->mac : 0;
}

int bm_onu_link_queue(int onu, int link) {
  link_t *k = link_at(onu, link);
  return k ? (k->tail - k->head + QUEUE_MAX) % QUEUE_MAX : 0;
}

int bm_onu_count(int onu, int what) {
  if (onu < 0 || onu >= onu_count || what < 0 || what >= BM_ONU_CNT_N) return 0;
  return onus[onu].count[what];
}

void bm_onu_deregister_request(int onu, int link) {
  link_t *k = link_at(onu, link);
  if (k && k->state == BM_LINK_REGISTERED) k->dereg_request = 1;
}

void bm_onu_overrun(int onu, int tq) {
  if (onu >= 0 && onu < onu_count) onus[onu].overrun_tq = tq < 0 ? 0 : tq;
}

void bm_onu_fire_early(int onu, int64_t bits) {
  if (onu >= 0 && onu < onu_count) onus[onu].early_bits = bits < 0 ? 0 : bits;
}

void bm_onu_report_last(int onu, int on) {
  if (onu >= 0 && onu < onu_count) onus[onu].report_last = on != 0;
}

void bm_onu_wrong_llid(int onu, int link, int count) {
  link_t *k = link_at(onu, link);
  if (k) k->wrong_llid += count;
}

int bm_report_burst_tq(int onu) {
  if (onu < 0 || onu >= onu_count) return 0;
  return report_burst_tq(&onus[onu]);
}
