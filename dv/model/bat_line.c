#include <stdlib.h>
#include <string.h>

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
      if (bits_get(b->line, t - start)) {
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
