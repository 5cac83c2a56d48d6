#include "bat_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* CHECKSUMS */

uint8_t bm_crc8(const uint8_t *data, size_t len) {
  uint8_t crc = 0;
  for (size_t n = 0; n < len; n++) {
    for (int i = 0; i < 8; i++) {
      int feedback = ((crc >> 7) ^ (data[n] >> i)) & 1;
      crc = (uint8_t)((crc << 1) ^ (feedback ? 0x07 : 0x00));
    }
  }
  return crc;
}

uint8_t bm_preamble_crc8(uint16_t llid) {
  uint8_t bytes[5] = {0xD5, 0x55, 0x55, (uint8_t)(llid >> 8), (uint8_t)llid};
  return bm_crc8(bytes, 5);
}

uint32_t bm_crc32(const uint8_t *data, size_t len) {
  static uint32_t table[256];
  static int ready;
  if (!ready) {
    for (uint32_t n = 0; n < 256; n++) {
      uint32_t c = n;
      for (int k = 0; k < 8; k++) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
      table[n] = c;
    }
    ready = 1;
  }
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t n = 0; n < len; n++) crc = table[(crc ^ data[n]) & 0xFF] ^ (crc >> 8);
  return crc ^ 0xFFFFFFFFu;
}

/* SCRAMBLER */

#define SCR_MASK ((1ull << 58) - 1)

uint64_t bm_scramble(uint64_t *state, uint64_t payload) {
  uint64_t s = *state;
  uint64_t out = 0;
  for (int i = 0; i < 64; i++) {
    uint64_t bit = ((payload >> i) ^ (s >> 38) ^ (s >> 57)) & 1;
    out |= bit << i;
    s = ((s << 1) | bit) & SCR_MASK;
  }
  *state = s;
  return out;
}

uint64_t bm_descramble(uint64_t *state, uint64_t payload) {
  uint64_t s = *state;
  uint64_t out = 0;
  for (int i = 0; i < 64; i++) {
    uint64_t in = (payload >> i) & 1;
    out |= ((in ^ (s >> 38) ^ (s >> 57)) & 1) << i;
    s = ((s << 1) | in) & SCR_MASK;
  }
  *state = s;
  return out;
}

/* 64B/66B */

static const uint8_t term_type[8] = {0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF};

static void put_byte(uint64_t *pl, int index, uint8_t value) {
  *pl |= (uint64_t)value << (8 * index);
}

static uint8_t get_byte(uint64_t pl, int index) { return (uint8_t)(pl >> (8 * index)); }

int bm_encode_block(const uint8_t kind[8], const uint8_t byte[8], bm_blk_t *blk) {
  int data = 0, idle = 0, error = 0;
  for (int i = 0; i < 8; i++) {
    data += kind[i] == BM_CH_DATA;
    idle += kind[i] == BM_CH_IDLE;
    error += kind[i] == BM_CH_ERROR;
  }
  blk->pl = 0;

  if (data == 8) {
    blk->sh = 2;
    for (int i = 0; i < 8; i++) put_byte(&blk->pl, i, byte[i]);
    return 1;
  }
  blk->sh = 1;

  if (idle + error == 8) {
    put_byte(&blk->pl, 0, 0x1E);
    for (int i = 0; i < 8; i++)
      if (kind[i] == BM_CH_ERROR) blk->pl |= (uint64_t)0x1E << (8 + 7 * i);
    return 1;
  }

  if (kind[0] == BM_CH_START && data == 7) {
    put_byte(&blk->pl, 0, 0x78);
    for (int i = 1; i < 8; i++) put_byte(&blk->pl, i, byte[i]);
    return 1;
  }

  if (kind[4] == BM_CH_START && idle == 4 && data == 3 && kind[0] == BM_CH_IDLE &&
      kind[3] == BM_CH_IDLE) {
    put_byte(&blk->pl, 0, 0x33);
    for (int i = 5; i < 8; i++) put_byte(&blk->pl, i, byte[i]);
    return 1;
  }

  for (int k = 0; k < 8; k++) {
    if (kind[k] != BM_CH_TERM) continue;
    for (int i = 0; i < k; i++)
      if (kind[i] != BM_CH_DATA) return 0;
    for (int i = k + 1; i < 8; i++)
      if (kind[i] != BM_CH_IDLE) return 0;
    put_byte(&blk->pl, 0, term_type[k]);
    for (int i = 0; i < k; i++) put_byte(&blk->pl, i + 1, byte[i]);
    return 1;
  }
  return 0;
}

int bm_decode_block(bm_blk_t blk, uint8_t kind[8], uint8_t byte[8]) {
  memset(byte, 0, 8);
  if (blk.sh == 2) {
    for (int i = 0; i < 8; i++) {
      kind[i] = BM_CH_DATA;
      byte[i] = get_byte(blk.pl, i);
    }
    return 1;
  }
  if (blk.sh != 1) return 0;

  uint8_t type = get_byte(blk.pl, 0);
  if (type == 0x1E) {
    for (int i = 0; i < 8; i++) {
      unsigned code = (unsigned)((blk.pl >> (8 + 7 * i)) & 0x7F);
      if (code == 0x00)
        kind[i] = BM_CH_IDLE;
      else if (code == 0x1E)
        kind[i] = BM_CH_ERROR;
      else
        return 0;
    }
    return 1;
  }
  if (type == 0x78) {
    kind[0] = BM_CH_START;
    for (int i = 1; i < 8; i++) {
      kind[i] = BM_CH_DATA;
      byte[i] = get_byte(blk.pl, i);
    }
    return 1;
  }
  if (type == 0x33) {
    for (int i = 0; i < 4; i++) kind[i] = BM_CH_IDLE;
    kind[4] = BM_CH_START;
    for (int i = 5; i < 8; i++) {
      kind[i] = BM_CH_DATA;
      byte[i] = get_byte(blk.pl, i);
    }
    return 1;
  }
  for (int k = 0; k < 8; k++) {
    if (type != term_type[k]) continue;
    for (int i = 0; i < k; i++) {
      kind[i] = BM_CH_DATA;
      byte[i] = get_byte(blk.pl, i + 1);
    }
    kind[k] = BM_CH_TERM;
    for (int i = k + 1; i < 8; i++) kind[i] = BM_CH_IDLE;
    return 1;
  }
  return 0;
}

/* ARITHMETIC */

int bm_fec_overhead(int phase, int blocks) { return 4 * ((phase + blocks) / BM_CW_DATA); }

double bm_ds_bound_bytes_per_cycle(void) { return 16.0 * BM_CW_DATA / (BM_CW_DATA + BM_CW_PAR); }

/* Cycles that frames of these total bytes (with FCS) need at the exact bound */
double bm_ds_bound_cycles(int64_t frame_bytes, int64_t frames) {
  return (double)(frame_bytes + 20 * frames) / bm_ds_bound_bytes_per_cycle();
}

int bm_grant_blocks(int data_blocks) {
  int codewords = (data_blocks + BM_CW_DATA - 1) / BM_CW_DATA;
  return data_blocks + BM_CW_PAR * codewords + 2;
}

int bm_grant_tq(int data_blocks, int laser_on, int sync_time) {
  return laser_on + sync_time + (2 * bm_grant_blocks(data_blocks) + 4) / 5;
}

int bm_report_blocks(uint32_t queued_bytes) {
  return (int)(((uint64_t)queued_bytes + BM_REPORT_FOOTPRINT + 7) / 8);
}

int bm_max_data_blocks(int grant_tq, int laser_on, int sync_time) {
  int best = 0;
  for (int d = 1; d < 200000; d++) {
    if (bm_grant_tq(d, laser_on, sync_time) > grant_tq) break;
    best = d;
  }
  return best;
}

void bm_mirror_block(bm_mirror_t *m, int all_idle) {
  if (all_idle && m->deficit > 0) {
    m->deficit--;
    return;
  }
  m->phase++;
  if (m->phase == BM_CW_DATA) {
    m->phase = 0;
    m->deficit += BM_CW_PAR;
  }
}

/* RANDOM */

uint64_t bm_rand(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint32_t bm_rand_range(uint64_t *state, uint32_t lo, uint32_t hi) {
  if (hi <= lo) return lo;
  return lo + (uint32_t)(bm_rand(state) % ((uint64_t)hi - lo + 1));
}

/* FRAME STORE */

typedef struct {
  int len;
  uint8_t *data;
} stored_frame_t;

static stored_frame_t *store;
static int store_count, store_cap;

void bm_frame_store_reset(void) {
  for (int i = 0; i < store_count; i++) free(store[i].data);
  store_count = 0;
}

int bm_frame_from_bytes(const uint8_t *data, int len) {
  if (store_count == store_cap) {
    store_cap = store_cap ? 2 * store_cap : 1024;
    store = (stored_frame_t *)realloc(store, sizeof(stored_frame_t) * (size_t)store_cap);
  }
  stored_frame_t *f = &store[store_count];
  f->len = len;
  f->data = (uint8_t *)malloc((size_t)len + 1);
  memcpy(f->data, data, (size_t)len);
  return store_count++;
}

/* Random frame of len bytes, DA to payload, with its id in the payload */
int bm_frame_new(int len, uint64_t seed) {
  uint8_t buf[4096];
  uint64_t rng = seed;
  if (len < 14) len = 14;
  if (len > 4000) len = 4000;
  for (int i = 0; i < len; i++) buf[i] = (uint8_t)bm_rand(&rng);
  buf[0] = (uint8_t)((buf[0] & 0xFC) | 0x02);
  buf[6] = (uint8_t)((buf[6] & 0xFC) | 0x02);
  buf[12] = 0x88;
  buf[13] = 0xB5;
  int id = store_count;
  if (len >= 18) {
    buf[14] = (uint8_t)(id >> 24);
    buf[15] = (uint8_t)(id >> 16);
    buf[16] = (uint8_t)(id >> 8);
    buf[17] = (uint8_t)id;
  }
  return bm_frame_from_bytes(buf, len);
}

int bm_frame_len(int id) { return (id >= 0 && id < store_count) ? store[id].len : -1; }

const uint8_t *bm_frame_data(int id) {
  return (id >= 0 && id < store_count) ? store[id].data : NULL;
}

/* One frame a line in hex, '#' starts a comment line */
int bm_frame_load_hex(const char *path, int *ids, int max) {
  FILE *file = fopen(path, "r");
  if (!file) return -1;
  static char line[8192];
  uint8_t buf[4096];
  int count = 0;
  while (count < max && fgets(line, sizeof line, file)) {
    if (line[0] == '#' || line[0] == '\n') continue;
    int len = 0;
    for (char *p = line; p[0] && p[1] && len < (int)sizeof buf; p += 2) {
      unsigned value;
      if (sscanf(p, "%2x", &value) != 1) break;
      buf[len++] = (uint8_t)value;
    }
    if (len >= 14) ids[count++] = bm_frame_from_bytes(buf, len);
  }
  fclose(file);
  return count;
}

/* MPCP FRAMES */

static const uint8_t mpcp_da[6] = {0x01, 0x80, 0xC2, 0x00, 0x00, 0x01};

int bm_mpcp_build(uint8_t out[60], uint64_t sa, uint16_t opcode, uint32_t ts,
                  const uint8_t *fields, int nfields) {
  memset(out, 0, 60);
  memcpy(out, mpcp_da, 6);
  for (int i = 0; i < 6; i++) out[6 + i] = (uint8_t)(sa >> (8 * (5 - i)));
  out[12] = 0x88;
  out[13] = 0x08;
  out[14] = (uint8_t)(opcode >> 8);
  out[15] = (uint8_t)opcode;
  for (int i = 0; i < 4; i++) out[16 + i] = (uint8_t)(ts >> (8 * (3 - i)));
  if (nfields > 40) nfields = 40;
  memcpy(out + 20, fields, (size_t)nfields);
  return 60;
}
