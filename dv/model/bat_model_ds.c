#include <string.h>

#include "bat_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* VECTOR HELPERS */

static void vec_to_words(const svBitVecVal *vec, int bits, uint64_t *words) {
  int n32 = (bits + 31) / 32;
  int n64 = (bits + 63) / 64;
  memset(words, 0, sizeof(uint64_t) * (size_t)n64);
  for (int i = 0; i < n32; i++) words[i / 2] |= (uint64_t)vec[i] << (32 * (i % 2));
  if (bits % 64) words[n64 - 1] &= (1ull << (bits % 64)) - 1;
}

static void bytes_to_vec(const uint8_t *bytes, int count, svBitVecVal *vec) {
  int n32 = (count + 3) / 4;
  for (int i = 0; i < n32; i++) vec[i] = 0;
  for (int i = 0; i < count; i++) vec[i / 4] |= (svBitVecVal)bytes[i] << (8 * (i % 4));
}

/* SET-UP */

static bm_mirror_t mirror;
static bm_ds_frame_t popped;

void ds_model_init(long long seed) {
  (void)seed;
  bm_rs_init();
  bm_ds_reset();
  bm_frame_store_reset();
  memset(&mirror, 0, sizeof mirror);
  memset(&popped, 0, sizeof popped);
}

/* CLIENT FRAMES */

int ds_model_frame_load(const char *path, int max, int *first) {
  static int ids[8192];
  if (max > 8192) max = 8192;
  int count = bm_frame_load_hex(path, ids, max);
  *first = count > 0 ? ids[0] : -1;
  for (int i = 1; i < count; i++)
    if (ids[i] != ids[0] + i) return -2;
  return count;
}

int ds_model_frame_len(int id) { return bm_frame_len(id); }

/* A new stored frame holding the first len bytes of frame id */
int ds_model_frame_prefix(int id, int len) {
  const uint8_t *data = bm_frame_data(id);
  if (!data || len < 1 || len > bm_frame_len(id)) return -1;
  return bm_frame_from_bytes(data, len);
}

void ds_model_frame_beat(int id, int beat, svBitVecVal *data, svBitVecVal *keep, svBit *last) {
  const uint8_t *bytes = bm_frame_data(id);
  int len = bm_frame_len(id);
  uint8_t chunk[16];
  memset(chunk, 0, sizeof chunk);
  int from = 16 * beat;
  int count = len - from;
  if (count > 16) count = 16;
  if (count < 0) count = 0;
  if (bytes && count) memcpy(chunk, bytes + from, (size_t)count);
  bytes_to_vec(chunk, 16, data);
  keep[0] = count >= 16 ? 0xFFFFu : (svBitVecVal)((1u << count) - 1);
  *last = from + 16 >= len;
}

/* LINE RECEIVER */

void ds_model_line_reset(void) {
  bm_ds_reset();
  memset(&popped, 0, sizeof popped);
}

void ds_model_line_push(long long cycle, const svBitVecVal *word) {
  uint64_t words[3];
  vec_to_words(word, 132, words);
  bm_ds_push(cycle, words);
}

/* flags: [0] preamble, [1] CRC-8, [2] FCS, [3] error, [4] MPCP, [5] slot;
   place: [7:0] /S/ position, [15:8] end position, [23:16] end byte, [31:24] lane */
int ds_model_line_pop(long long *s_bit, long long *end_block, int *llid, int *len, int *flags,
                      int *place) {
  if (!bm_ds_pop(&popped)) return 0;
  *s_bit = popped.s_bit;
  *end_block = popped.end_block;
  *llid = popped.llid;
  *len = popped.len;
  int mpcp = popped.len >= 14 && popped.data[12] == 0x88 && popped.data[13] == 0x08;
  *flags = popped.preamble_ok | popped.crc8_ok << 1 | popped.fcs_ok << 2 | popped.error << 3 |
           mpcp << 4 | popped.s_slot << 5;
  *place = popped.s_pos | popped.end_pos << 8 | popped.end_byte << 16 | popped.s_lane << 24;
  return 1;
}

/* The popped frame equals frame id padded to 60 bytes; pad bytes must be zero */
int ds_model_line_match(int id) {
  int len = bm_frame_len(id);
  int want = len < 60 ? 60 : len;
  if (len < 0 || popped.len != want) return 0;
  if (memcmp(popped.data, bm_frame_data(id), (size_t)len) != 0) return 0;
  for (int i = len; i < want; i++)
    if (popped.data[i]) return 0;
  return 1;
}

/* The popped bytes are a leading part of frame id */
int ds_model_line_prefix(int id) {
  int len = bm_frame_len(id);
  if (len < 0 || popped.len > len) return 0;
  return memcmp(popped.data, bm_frame_data(id), (size_t)popped.len) == 0;
}

void ds_model_line_head(svBitVecVal *frame) {
  uint8_t bytes[60];
  memset(bytes, 0, sizeof bytes);
  memcpy(bytes, popped.data, (size_t)(popped.len < 60 ? popped.len : 60));
  bytes_to_vec(bytes, 60, frame);
}

int ds_model_line_crc32(void) { return (int)bm_crc32(popped.data, (size_t)popped.len); }

long long ds_model_line_stat(int which) {
  const bm_ds_stats_t *s = bm_ds_stats();
  switch (which) {
    case 0: return s->blocks;
    case 1: return s->codewords;
    case 2: return s->cw_corrected;
    case 3: return s->cw_failed;
    case 4: return s->sync_losses;
    case 5: return s->code_errors;
    case 6: return s->frames;
    case 7: return s->bad_frames;
    case 8: return s->idle_blocks;
    case 9: return s->data_blocks;
    case 10: return s->locked;
    default: return -1;
  }
}

/* MAC CONTROL MIRROR */

void ds_model_mirror_reset(void) { memset(&mirror, 0, sizeof mirror); }

/* Returns 1 when the PCS deletes this block */
int ds_model_mirror_block(int all_idle) {
  int deficit = mirror.deficit;
  bm_mirror_block(&mirror, all_idle);
  return all_idle && deficit > 0;
}

int ds_model_mirror_phase(void) { return mirror.phase; }

int ds_model_mirror_deficit(void) { return mirror.deficit; }

/* ARITHMETIC */

double ds_model_bound_cycles(long long frame_bytes, long long frames) {
  return bm_ds_bound_cycles(frame_bytes, frames);
}

int ds_model_fec_overhead(int phase, int blocks) { return bm_fec_overhead(phase, blocks); }

int ds_model_crc8(int llid) { return bm_preamble_crc8((uint16_t)llid); }

#ifdef __cplusplus
}
#endif
