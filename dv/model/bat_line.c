#include <stdlib.h>
#include <string.h>

#include "bat_8b10b.h"
#include "bat_line.h"

/* BIT HELPERS */

static uint64_t word_bits(const uint64_t word[3], int pos, int count) {
  uint64_t value = 0;
  for (int i = 0; i < count; i++) {
    int bit = pos + i;
    value |= ((word[bit / 64] >> (bit % 64)) & 1ull) << i;
  }
  return value;
}

void bm_bits_put(uint8_t *buf, int64_t pos, uint64_t value, int count) {
  for (int i = 0; i < count; i++, pos++)
    if ((value >> i) & 1) buf[pos / 8] |= (uint8_t)(1u << (pos % 8));
}

static int bits_get(const uint8_t *buf, int64_t pos) { return (buf[pos / 8] >> (pos % 8)) & 1; }

/* DOWNSTREAM RECEIVER */

#define DS_QUEUE 64
#define DS_RING 31

typedef struct {
  bm_blk_t blk;
  int64_t index;
} ring_blk_t;

static struct {
  ring_blk_t ring[DS_RING];
  int ring_count;
  int locked;
  int position;  /* blocks into the current codeword, 0..30 */
  ring_blk_t cw[BM_CW_DATA + BM_CW_PAR];
  uint64_t scrambler;
  int in_frame;
  bm_ds_frame_t frame;
  int frame_bytes; /* bytes after /S/, preamble included */
  uint8_t raw[2200];
  int last_pos, last_byte;
  int64_t cw_number;
  bm_ds_frame_t queue[DS_QUEUE];
  int head, tail;
  bm_ds_stats_t stats;
} ds;

void bm_ds_reset(void) {
  memset(&ds, 0, sizeof ds);
  ds.scrambler = (1ull << 58) - 1;
}

const bm_ds_stats_t *bm_ds_stats(void) {
  ds.stats.locked = ds.locked;
  return &ds.stats;
}

int bm_ds_pop(bm_ds_frame_t *out) {
  if (ds.head == ds.tail) return 0;
  *out = ds.queue[ds.head];
  ds.head = (ds.head + 1) % DS_QUEUE;
  return 1;
}

static void frame_emit(int error) {
  bm_ds_frame_t *f = &ds.frame;
  int n = ds.frame_bytes;
  f->error = error;
  f->preamble_ok = n >= 7 && ds.raw[0] == 0x55 && ds.raw[1] == 0xD5 && ds.raw[2] == 0x55 &&
                   ds.raw[3] == 0x55;
  f->llid = n >= 7 ? (uint16_t)(ds.raw[4] << 8 | ds.raw[5]) : 0;
  f->crc8_ok = n >= 7 && bm_crc8(ds.raw + 1, 5) == ds.raw[6];
  int body = n - 7;
  f->fcs_ok = 0;
  f->len = 0;
  if (body >= 4) {
    uint32_t fcs = bm_crc32(ds.raw + 7, (size_t)(body - 4));
    const uint8_t *tail = ds.raw + 7 + body - 4;
    uint32_t sent = (uint32_t)tail[0] | (uint32_t)tail[1] << 8 | (uint32_t)tail[2] << 16 |
                    (uint32_t)tail[3] << 24;
    f->fcs_ok = fcs == sent;
    f->len = body - 4;
    memcpy(f->data, ds.raw + 7, (size_t)f->len);
  }
  f->end_pos = ds.last_pos;
  f->end_byte = ds.last_byte;
  ds.stats.frames++;
  if (error || !f->fcs_ok || !f->crc8_ok || !f->preamble_ok) ds.stats.bad_frames++;
  int next = (ds.tail + 1) % DS_QUEUE;
  if (next != ds.head) {
    ds.queue[ds.tail] = *f;
    ds.tail = next;
  }
  ds.in_frame = 0;
}

static void data_block(bm_blk_t blk, int64_t index, int pos) {
  uint8_t kind[8], byte[8];
  ds.stats.data_blocks++;
  blk.pl = bm_descramble(&ds.scrambler, blk.pl);
  if (!bm_decode_block(blk, kind, byte)) {
    ds.stats.code_errors++;
    if (ds.in_frame) {
      ds.frame.end_block = index;
      frame_emit(1);
    }
    return;
  }
  int idle = 1;
  for (int i = 0; i < 8; i++) idle &= kind[i] == BM_CH_IDLE;
  if (idle) ds.stats.idle_blocks++;

  for (int i = 0; i < 8; i++) {
    switch (kind[i]) {
      case BM_CH_START:
        if (ds.in_frame) {
          ds.frame.end_block = index;
          frame_emit(1);
        }
        memset(&ds.frame, 0, offsetof(bm_ds_frame_t, data));
        ds.frame.s_bit = index * 66;
        ds.frame.s_lane = i;
        ds.frame.s_slot = (int)(index & 1);
        ds.frame.s_pos = pos;
        ds.frame_bytes = 0;
        ds.in_frame = 1;
        break;
      case BM_CH_DATA:
        if (ds.in_frame) {
          if (ds.frame_bytes < (int)sizeof ds.raw) ds.raw[ds.frame_bytes++] = byte[i];
          ds.last_pos = pos;
          ds.last_byte = i;
        } else {
          ds.stats.code_errors++;
        }
        break;
      case BM_CH_TERM:
        if (ds.in_frame) {
          ds.frame.end_block = index;
          frame_emit(0);
        }
        break;
      case BM_CH_ERROR:
        if (ds.in_frame) {
          ds.frame.end_block = index;
          frame_emit(1);
        }
        break;
      default:
        if (ds.in_frame) {
          ds.frame.end_block = index;
          frame_emit(1);
        }
        break;
    }
  }
}

static void codeword_done(void) {
  bm_blk_t data[BM_CW_DATA], par[BM_CW_PAR];
  for (int i = 0; i < BM_CW_DATA; i++) data[i] = ds.cw[i].blk;
  for (int q = 0; q < BM_CW_PAR; q++) par[q] = ds.cw[BM_CW_DATA + q].blk;
  int corrected = bm_cw_decode(data, BM_CW_DATA, par);
  ds.stats.codewords++;
  if (corrected > 0) ds.stats.cw_corrected++;
  if (corrected < 0) ds.stats.cw_failed++;
  for (int i = 0; i < BM_CW_DATA; i++) data_block(data[i], ds.cw[i].index, i);
  ds.cw_number++;
}

static int parity_header(int q) { return (q == 0 || q == 3) ? 0 : 3; }

static void ds_block(bm_blk_t blk, int64_t index) {
  ds.stats.blocks++;
  if (!ds.locked) {
    memmove(ds.ring, ds.ring + 1, sizeof(ring_blk_t) * (DS_RING - 1));
    ds.ring[DS_RING - 1].blk = blk;
    ds.ring[DS_RING - 1].index = index;
    if (ds.ring_count < DS_RING) ds.ring_count++;
    int match = ds.ring_count >= 4;
    for (int q = 0; q < 4 && match; q++)
      match = ds.ring[DS_RING - 4 + q].blk.sh == parity_header(q);
    if (!match) return;
    ds.locked = 1;
    ds.position = 0;
    if (ds.ring_count == DS_RING) {
      memcpy(ds.cw, ds.ring, sizeof ds.cw);
      codeword_done();
    }
    ds.ring_count = 0;
    return;
  }

  ds.cw[ds.position].blk = blk;
  ds.cw[ds.position].index = index;
  if (ds.position >= BM_CW_DATA && blk.sh != parity_header(ds.position - BM_CW_DATA)) {
    ds.stats.sync_losses++;
    ds.locked = 0;
    ds.ring_count = 0;
    if (ds.in_frame) frame_emit(1);
    return;
  }
  ds.position++;
  if (ds.position == BM_CW_DATA + BM_CW_PAR) {
    codeword_done();
    ds.position = 0;
  }
}

void bm_ds_push(int64_t cycle, const uint64_t word[3]) {
  for (int slot = 0; slot < 2; slot++) {
    bm_blk_t blk;
    blk.sh = (uint8_t)word_bits(word, 66 * slot, 2);
    blk.pl = word_bits(word, 66 * slot + 2, 64);
    ds_block(blk, 2 * cycle + slot);
  }
}

/* UPSTREAM LINE */

static int sample_1g(const bm_burst_t *b, int64_t quarter);

#define US_ACTIVE 4096

static struct {
  int active[US_ACTIVE];
  int count;
} us;

void bm_us_reset(void) { us.count = 0; }

int bm_us_place(int id, int64_t t) {
  bm_burst_t *b = bm_burst_mut(id);
  if (!b || us.count == US_ACTIVE) return -1;
  b->olt_start = t;
  b->placed = 1;
  int overlaps = 0;
  for (int i = 0; i < us.count; i++) {
    const bm_burst_t *o = bm_burst(us.active[i]);
    if (o->olt_start < t + b->bits && t < o->olt_start + o->bits) overlaps++;
  }
  us.active[us.count++] = id;
  return overlaps;
}

void bm_us_word(int64_t cycle, uint64_t word[3], int *sd) {
  int64_t lo = cycle * BM_BITS_PER_CYCLE, hi = lo + BM_BITS_PER_CYCLE;
  word[0] = word[1] = word[2] = 0;
  *sd = 0;
  for (int i = 0; i < us.count; i++) {
    const bm_burst_t *b = bm_burst(us.active[i]);
    int64_t start = b->olt_start, end = b->olt_start + b->bits;
    if (end <= lo || start >= hi) continue;
    *sd = 1;
    int64_t from = start > lo ? start : lo, to = end < hi ? end : hi;
    for (int64_t t = from; t < to; t++)
      if (b->rate_1g ? sample_1g(b, 4 * t + 2) == 1 : bits_get(b->line, t - start)) {
        int bit = (int)(t - lo);
        word[bit / 64] |= 1ull << (bit % 64);
      }
  }
}

void bm_us_retire(int64_t cycle) {
  int64_t lo = cycle * BM_BITS_PER_CYCLE;
  int kept = 0;
  for (int i = 0; i < us.count; i++) {
    const bm_burst_t *b = bm_burst(us.active[i]);
    if (b->olt_start + b->bits < lo)
      bm_burst_release(us.active[i]);
    else
      us.active[kept++] = us.active[i];
  }
  us.count = kept;
}

/* 1.25 GB/S BURSTS */

#define SPECIAL 0x100
#define IDLE_SECOND 0x200 /* D5.6 or D16.2, chosen by the disparity before its K28.5 */
#define K28_5 (SPECIAL | 0xBC)
#define K27_7 (SPECIAL | 0xFB)
#define K28_2 (SPECIAL | 0x5C)
#define K29_7 (SPECIAL | 0xFD)
#define K23_7 (SPECIAL | 0xF7)

typedef struct {
  int start;
  int len; /* DA to FCS */
  int fec;
  uint8_t *bytes; /* preamble bytes 1 to 7, then DA to FCS */
} frame1g_t;

typedef struct {
  int pos;
  int kind;
  int value;
} fault1g_t;

typedef struct {
  int laser_on;
  int sync_time;
  int groups;
  int nframes;
  frame1g_t *frame;
  int cap;
  fault1g_t *faults;
  int nfaults;
  uint16_t *symbols; /* last rendering, for bm_burst1g_symbol */
} frames1g_t;

int bm_line1g_groups(int len, int fec) {
  if (!fec) return 20 + len + (len & 1);
  int blocks = (len + 7 + BM_RS1G_K - 1) / BM_RS1G_K;
  return 22 + len + BM_RS1G_PAR * blocks + (len & 1);
}

void bm_burst1g_begin(bm_burst_t *b, int laser_on, int sync_time) {
  frames1g_t *f = (frames1g_t *)calloc(1, sizeof(frames1g_t));
  f->laser_on = laser_on;
  f->sync_time = sync_time;
  f->groups = 2 * (laser_on + sync_time);
  b->rate_1g = 1;
  b->frames_1g = f;
  b->bd_offset = (int64_t)(laser_on + sync_time) * BM_BITS_PER_TQ;
}

/* Appends a frame of len bytes (FCS not included); returns its start
   position from laser on, or -1 when the burst holds no more frames */
int bm_burst1g_add(bm_burst_t *b, uint16_t llid, const uint8_t *data, int len, int fec) {
  frames1g_t *f = (frames1g_t *)b->frames_1g;
  if (!f || f->nframes == BM_FRAMES_1G) return -1;
  if (f->nframes == f->cap) {
    f->cap = f->cap ? 2 * f->cap : 16;
    f->frame = (frame1g_t *)realloc(f->frame, sizeof(frame1g_t) * (size_t)f->cap);
    b->frame_start = (int *)realloc(b->frame_start, sizeof(int) * (size_t)f->cap);
    b->frame_len = (int *)realloc(b->frame_len, sizeof(int) * (size_t)f->cap);
    b->frame_fec = (uint8_t *)realloc(b->frame_fec, (size_t)f->cap);
  }
  frame1g_t *fr = &f->frame[f->nframes];
  int total = len + 4;
  fr->start = f->groups;
  fr->len = total;
  fr->fec = fec;
  fr->bytes = (uint8_t *)malloc((size_t)total + 7);
  uint8_t preamble[7] = {0x55, 0xD5, 0x55, 0x55, (uint8_t)(llid >> 8), (uint8_t)llid, bm_preamble_crc8(llid)};
  memcpy(fr->bytes, preamble, 7);
  memcpy(fr->bytes + 7, data, (size_t)len);
  uint32_t fcs = bm_crc32(data, (size_t)len);
  for (int i = 0; i < 4; i++) fr->bytes[7 + len + i] = (uint8_t)(fcs >> (8 * i));
  b->frame_start[f->nframes] = fr->start;
  b->frame_len[f->nframes] = total;
  b->frame_fec[f->nframes] = (uint8_t)fec;
  f->groups += bm_line1g_groups(total, fec);
  b->nframes_1g = ++f->nframes;
  return fr->start;
}

static void frames1g_free(bm_burst_t *b) {
  frames1g_t *f = (frames1g_t *)b->frames_1g;
  if (!f) return;
  for (int i = 0; i < f->nframes; i++) free(f->frame[i].bytes);
  free(f->frame);
  free(b->frame_start);
  free(b->frame_len);
  free(b->frame_fec);
  b->frame_start = b->frame_len = NULL;
  b->frame_fec = NULL;
  free(f->faults);
  free(f->symbols);
  free(f);
  b->frames_1g = NULL;
}

/* Symbols of every position from laser on; laser-on time is left at zero */
static void symbols1g(const frames1g_t *f, uint16_t *sym) {
  int pos = 2 * f->laser_on;
  for (; pos < 2 * (f->laser_on + f->sync_time); pos += 2) {
    sym[pos] = K28_5;
    sym[pos + 1] = IDLE_SECOND;
  }
  for (int k = 0; k < f->nframes; k++) {
    const frame1g_t *fr = &f->frame[k];
    int m = fr->len + 7;
    uint8_t *bytes = (uint8_t *)malloc((size_t)m);
    memcpy(bytes, fr->bytes, (size_t)m);
    for (int i = 0; i < f->nfaults; i++) {
      int at = f->faults[i].pos - fr->start - 1;
      if (f->faults[i].kind == BM_G1_BYTE && at >= 0 && at < m) bytes[at] = (uint8_t)f->faults[i].value;
    }
    pos = fr->start;
    sym[pos++] = fr->fec ? K28_2 : K27_7;
    for (int i = 0; i < m; i++) sym[pos++] = bytes[i];
    sym[pos++] = K29_7;
    sym[pos++] = K23_7;
    if (fr->fec) {
      for (int j = 0; 239 * j < m; j++) {
        int length = m - 239 * j < 239 ? m - 239 * j : 239;
        uint8_t parity[BM_RS1G_PAR];
        bm_rs1g_encode(bytes + 239 * j, length, parity);
        for (int q = 0; q < BM_RS1G_PAR; q++) sym[pos++] = parity[q];
      }
      sym[pos++] = K29_7;
      sym[pos++] = K23_7;
    }
    if (fr->len & 1) sym[pos++] = K23_7;
    while (pos < fr->start + bm_line1g_groups(fr->len, fr->fec)) {
      sym[pos++] = K28_5;
      sym[pos++] = IDLE_SECOND;
    }
    free(bytes);
  }
}

/* A code-group that is valid in neither column, holds no comma and leaves the
   running disparity as the code-group it replaces would, found once per
   entry and exit disparity */
static int violation_group(int rd_in, int rd_out) {
  static int table[2][2] = {{-1, -1}, {-1, -1}};
  int i = rd_in > 0, o = rd_out > 0;
  if (table[i][o] >= 0) return table[i][o];
  for (int group = 0; group < 1024; group++) {
    int rd = rd_in, control, violation, disparity;
    bm_8b10b_decode(group, &rd, &control, &violation, &disparity);
    int seven = group & 0x7F;
    if (!violation || (rd > 0) != o || seven == 0x7C || seven == 0x03) continue;
    table[i][o] = group;
    return group;
  }
  return 0;
}

static void render1g(bm_burst_t *b) {
  frames1g_t *f = (frames1g_t *)b->frames_1g;
  int groups = f->groups;
  uint16_t *sym = (uint16_t *)calloc((size_t)groups + 4, sizeof(uint16_t));
  uint8_t *kind = (uint8_t *)calloc((size_t)groups + 4, 1);
  uint8_t *value = (uint8_t *)calloc((size_t)groups + 4, 1);
  symbols1g(f, sym);
  for (int i = 0; i < f->nfaults; i++) {
    int pos = f->faults[i].pos;
    if (pos < 0 || pos >= groups || f->faults[i].kind == BM_G1_BYTE) continue;
    kind[pos] = (uint8_t)f->faults[i].kind;
    value[pos] = (uint8_t)f->faults[i].value;
  }

  free(b->line);
  b->ui = (int64_t)groups * 10;
  b->bits = (b->ui * BM_QUARTERS_PER_UI + 3) / 4;
  b->line = (uint8_t *)calloc((size_t)(b->ui / 8 + 16), 1);
  b->line_bytes = groups - 2 * (f->laser_on + f->sync_time);

  /* Laser-on time carries a 1010 pattern, which holds no comma */
  for (int64_t u = 0; u < (int64_t)f->laser_on * BM_UI_PER_TQ; u++)
    if (u & 1) b->line[u / 8] |= (uint8_t)(1u << (u % 8));

  int rd = -1, rd_before_idle = -1;
  for (int pos = 2 * f->laser_on; pos < groups; pos++) {
    int s = sym[pos];
    if (s == K28_5) rd_before_idle = rd;
    if (s & IDLE_SECOND) s = rd_before_idle > 0 ? 0xC5 : 0x50;
    if (kind[pos] == BM_G1_SPECIAL) s = SPECIAL | value[pos];
    if (kind[pos] == BM_G1_LINE) s = value[pos];
    int entry = rd, group;
    if (kind[pos] == BM_G1_DISPARITY) {
      int other = -entry;
      group = bm_8b10b_encode((uint8_t)s, (s & SPECIAL) != 0, &other);
      /* A neutral code-group is the same in both columns */
      if (group < 0) group = 0;
    } else {
      group = bm_8b10b_encode((uint8_t)s, (s & SPECIAL) != 0, &rd);
      if (group < 0) group = 0;
      if (kind[pos] == BM_G1_VIOLATION) group = violation_group(entry, rd);
      rd = entry;
    }
    int control, violation, disparity;
    bm_8b10b_decode(group, &rd, &control, &violation, &disparity);
    sym[pos] = (uint16_t)s;
    bm_bits_put(b->line, (int64_t)pos * 10, (uint64_t)group, 10);
  }
  free(f->symbols);
  f->symbols = sym;
  free(kind);
  free(value);
}

void bm_burst1g_render(bm_burst_t *b) {
  if (b && b->frames_1g) render1g(b);
}

int bm_burst1g_fault(int id, int pos, int kind, int value) {
  bm_burst_t *b = bm_burst_mut(id);
  if (!b || !b->frames_1g || b->placed) return 0;
  frames1g_t *f = (frames1g_t *)b->frames_1g;
  if (pos < 2 * f->laser_on || pos >= f->groups) return 0;
  if (kind == BM_G1_DISPARITY) {
    /* A code-group that is the same in both columns cannot take one */
    int s = f->symbols ? f->symbols[pos] : 0;
    int negative = -1, positive = 1;
    if (bm_8b10b_encode((uint8_t)s, (s & SPECIAL) != 0, &negative) ==
        bm_8b10b_encode((uint8_t)s, (s & SPECIAL) != 0, &positive))
      return 0;
  }
  f->faults = (fault1g_t *)realloc(f->faults, sizeof(fault1g_t) * (size_t)(f->nfaults + 1));
  f->faults[f->nfaults].pos = pos;
  f->faults[f->nfaults].kind = kind;
  f->faults[f->nfaults].value = value;
  f->nfaults++;
  render1g(b);
  return 1;
}

int bm_burst1g_symbol(int id, int pos) {
  const bm_burst_t *b = bm_burst(id);
  if (!b || !b->frames_1g) return -1;
  const frames1g_t *f = (const frames1g_t *)b->frames_1g;
  if (!f->symbols || pos < 0 || pos >= f->groups) return -1;
  return f->symbols[pos] & 0x1FF;
}

int bm_burst1g_bit_errors(int id, int from, double ratio, uint64_t seed) {
  bm_burst_t *b = bm_burst_mut(id);
  if (!b || !b->line || !b->rate_1g || ratio <= 0.0) return 0;
  uint64_t state = seed;
  int flipped = 0;
  for (int64_t u = (int64_t)from * 10; u < b->ui; u++) {
    double draw = (double)(bm_rand(&state) >> 11) / 9007199254740992.0;
    if (draw >= ratio) continue;
    b->line[u / 8] ^= (uint8_t)(1u << (u % 8));
    flipped++;
  }
  return flipped;
}

void bm_burst1g_release(bm_burst_t *b) { frames1g_free(b); }

/* 1.25 GB/S LINE */

static int sample_1g(const bm_burst_t *b, int64_t quarter) {
  int64_t rel = quarter - 4 * b->olt_start;
  if (rel < 0) return -1;
  if (b->rate_1g) {
    int64_t n = rel / BM_QUARTERS_PER_UI;
    return n < b->ui ? bits_get(b->line, n) : -1;
  }
  int64_t t = rel / 4;
  return t < b->bits ? bits_get(b->line, t) : -1;
}

void bm_us1g_word(int64_t cycle, uint16_t *word, int *sd) {
  int64_t lo = cycle * BM_BITS_PER_CYCLE, hi = lo + BM_BITS_PER_CYCLE;
  *word = 0;
  *sd = 0;
  for (int i = 0; i < us.count; i++) {
    const bm_burst_t *b = bm_burst(us.active[i]);
    if (b->olt_start + b->bits <= lo || b->olt_start >= hi) continue;
    *sd = 1;
    for (int j = 0; j < BM_UI_PER_CYCLE; j++) {
      int64_t slot = cycle * BM_UI_PER_CYCLE + j;
      if (sample_1g(b, slot * BM_QUARTERS_PER_UI + BM_QUARTERS_PER_UI / 2) == 1) *word |= (uint16_t)(1u << j);
    }
  }
}

int64_t bm_us1g_slot(int id, int64_t n) {
  const bm_burst_t *b = bm_burst(id);
  if (!b) return -1;
  int64_t need = BM_QUARTERS_PER_UI * n + 4 * b->olt_start - BM_QUARTERS_PER_UI / 2;
  return need <= 0 ? -((-need) / BM_QUARTERS_PER_UI) : (need + BM_QUARTERS_PER_UI - 1) / BM_QUARTERS_PER_UI;
}
