#include <stdio.h>
#include <string.h>

#include "bat_8b10b.h"
#include "bat_model.h"
#include "bat_selftest.h"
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

static void words_to_vec(const uint64_t *words, int bits, svBitVecVal *vec) {
  int n32 = (bits + 31) / 32;
  for (int i = 0; i < n32; i++) vec[i] = (svBitVecVal)(words[i / 2] >> (32 * (i % 2)));
  if (bits % 32) vec[n32 - 1] &= (1u << (bits % 32)) - 1;
}

static void bytes_to_vec(const uint8_t *bytes, int count, svBitVecVal *vec) {
  int n32 = (count + 3) / 4;
  for (int i = 0; i < n32; i++) vec[i] = 0;
  for (int i = 0; i < count; i++) vec[i / 4] |= (svBitVecVal)bytes[i] << (8 * (i % 4));
}

static void vec_to_bytes(const svBitVecVal *vec, int count, uint8_t *bytes) {
  for (int i = 0; i < count; i++) bytes[i] = (uint8_t)(vec[i / 4] >> (8 * (i % 4)));
}

/* SET-UP */

void bm_dpi_init(long long seed) {
  bm_rs_init();
  bm_ds_reset();
  bm_onu_reset((uint64_t)seed);
  bm_frame_store_reset();
}

/* FRAME STORE */

int bm_dpi_frame_new(int len, long long seed) { return bm_frame_new(len, (uint64_t)seed); }

int bm_dpi_frame_len(int id) { return bm_frame_len(id); }

/* Overwrites one byte of a stored frame */
void bm_dpi_frame_poke(int id, int offset, int value) {
  uint8_t *bytes = (uint8_t *)bm_frame_data(id);
  if (bytes && offset >= 0 && offset < bm_frame_len(id)) bytes[offset] = (uint8_t)value;
}

int bm_dpi_frame_load(const char *path, int max, int *first) {
  static int ids[4096];
  if (max > 4096) max = 4096;
  int count = bm_frame_load_hex(path, ids, max);
  *first = count > 0 ? ids[0] : -1;
  return count;
}

/* Beat of a stored frame as the client sends it: 16 bytes, byte 0 in [7:0] */
void bm_dpi_frame_beat(int id, int beat, svBitVecVal *data, svBitVecVal *keep, svBit *last) {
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

/* UPSTREAM CLIENT RECEIVER */

static uint8_t rx_buf[4096];
static int rx_len;

void bm_dpi_rx_clear(void) { rx_len = 0; }

int bm_dpi_rx_beat(const svBitVecVal *data, const svBitVecVal *keep) {
  uint8_t chunk[16];
  vec_to_bytes(data, 16, chunk);
  int count = 0;
  unsigned k = keep[0] & 0xFFFFu;
  while (count < 16 && ((k >> count) & 1)) count++;
  int contiguous = (k >> count) == 0;
  if (rx_len + count <= (int)sizeof rx_buf) {
    memcpy(rx_buf + rx_len, chunk, (size_t)count);
    rx_len += count;
  }
  return contiguous && count > 0;
}

int bm_dpi_rx_len(void) { return rx_len; }

int bm_dpi_rx_match(int id) {
  int len = bm_frame_len(id);
  return len == rx_len && memcmp(bm_frame_data(id), rx_buf, (size_t)len) == 0;
}

int bm_dpi_rx_id(void) {
  if (rx_len < 18) return -1;
  return (int)((uint32_t)rx_buf[14] << 24 | (uint32_t)rx_buf[15] << 16 | (uint32_t)rx_buf[16] << 8 |
               rx_buf[17]);
}

/* DOWNSTREAM LINE */

static bm_ds_frame_t ds_frame;

void bm_dpi_ds_reset(void) { bm_ds_reset(); }

void bm_dpi_ds_push(long long cycle, const svBitVecVal *word) {
  uint64_t words[3];
  vec_to_words(word, 132, words);
  bm_ds_push(cycle, words);
}

/* flags: [0] preamble, [1] CRC-8, [2] FCS, [3] error, [4] MPCP, [5] slot;
   place: [7:0] /S/ position, [15:8] end position, [23:16] end byte, [31:24] lane */
int bm_dpi_ds_pop(long long *s_bit, long long *end_block, int *llid, int *len, int *flags,
                  int *place) {
  if (!bm_ds_pop(&ds_frame)) return 0;
  *s_bit = ds_frame.s_bit;
  *end_block = ds_frame.end_block;
  *llid = ds_frame.llid;
  *len = ds_frame.len;
  int mpcp = ds_frame.len >= 14 && ds_frame.data[12] == 0x88 && ds_frame.data[13] == 0x08;
  *flags = ds_frame.preamble_ok | ds_frame.crc8_ok << 1 | ds_frame.fcs_ok << 2 | ds_frame.error << 3 |
           mpcp << 4 | ds_frame.s_slot << 5;
  *place = ds_frame.s_pos | ds_frame.end_pos << 8 | ds_frame.end_byte << 16 | ds_frame.s_lane << 24;
  return 1;
}

/* The client frame padded to 60 bytes must equal the popped frame. Pad bytes
   are compared only when strict is set. */
int bm_dpi_ds_match(int id, int strict) {
  int len = bm_frame_len(id);
  int want = len < 60 ? 60 : len;
  if (ds_frame.len != want) return 0;
  if (memcmp(ds_frame.data, bm_frame_data(id), (size_t)len) != 0) return 0;
  if (strict)
    for (int i = len; i < want; i++)
      if (ds_frame.data[i]) return 0;
  return 1;
}

int bm_dpi_ds_id(void) {
  if (ds_frame.len < 18) return -1;
  const uint8_t *d = ds_frame.data;
  return (int)((uint32_t)d[14] << 24 | (uint32_t)d[15] << 16 | (uint32_t)d[16] << 8 | d[17]);
}

void bm_dpi_ds_mpcp(svBitVecVal *frame) {
  uint8_t bytes[60];
  memset(bytes, 0, sizeof bytes);
  memcpy(bytes, ds_frame.data, (size_t)(ds_frame.len < 60 ? ds_frame.len : 60));
  bytes_to_vec(bytes, 60, frame);
}

long long bm_dpi_ds_stat(int which) {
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
    default: return 0;
  }
}

/* ONU MODEL */

int bm_dpi_onu_add(long long mac, int links, int laser_on, int laser_off, int sync_time,
                   int timeout, int disc_permille, int pending_max, long long seed) {
  bm_onu_cfg_t cfg;
  cfg.laser_on = laser_on;
  cfg.laser_off = laser_off;
  cfg.sync_time = sync_time;
  cfg.timeout = (uint32_t)timeout;
  cfg.disc_permille = disc_permille;
  cfg.pending_max = pending_max;
  cfg.seed = (uint64_t)seed;
  cfg.rate_1g = 0;
  cfg.fec_capable = 0;
  return bm_onu_add((uint64_t)mac, links, &cfg);
}

int bm_dpi_onu_add_1g(long long mac, int links, int laser_on, int laser_off, int sync_time,
                      int timeout, int disc_permille, int pending_max, int fec_capable) {
  bm_onu_cfg_t cfg;
  cfg.laser_on = laser_on;
  cfg.laser_off = laser_off;
  cfg.sync_time = sync_time;
  cfg.timeout = (uint32_t)timeout;
  cfg.disc_permille = disc_permille;
  cfg.pending_max = pending_max;
  cfg.seed = 0;
  cfg.rate_1g = 1;
  cfg.fec_capable = fec_capable;
  return bm_onu_add((uint64_t)mac, links, &cfg);
}

int bm_dpi_onu_rate_1g(int onu) { return bm_onu_rate_1g(onu); }
int bm_dpi_onu_link_fec(int onu, int link) { return bm_onu_link_fec(onu, link); }

void bm_dpi_onu_timing(int onu, int laser_on, int laser_off, int sync_time, int timeout,
                       int disc_permille, int pending_max, long long seed) {
  bm_onu_cfg_t cfg;
  cfg.laser_on = laser_on;
  cfg.laser_off = laser_off;
  cfg.sync_time = sync_time;
  cfg.timeout = (uint32_t)timeout;
  cfg.disc_permille = disc_permille;
  cfg.pending_max = pending_max;
  cfg.seed = (uint64_t)seed;
  cfg.rate_1g = 0;
  cfg.fec_capable = 0;
  bm_onu_set_cfg(onu, &cfg);
}

void bm_dpi_onu_rx(int onu, long long t, int llid, const svBitVecVal *frame) {
  uint8_t bytes[60];
  vec_to_bytes(frame, 60, bytes);
  bm_onu_rx(onu, t, (uint16_t)llid, bytes);
}

long long bm_dpi_onu_due(int onu) { return bm_onu_due(onu); }

int bm_dpi_onu_fire(int onu, long long t, long long *start) {
  int64_t begin;
  int id = bm_onu_fire(onu, t, &begin);
  *start = begin;
  return id;
}

int bm_dpi_onu_enqueue(int onu, int link, int frame_id) { return bm_onu_enqueue(onu, link, frame_id); }
int bm_dpi_onu_link_state(int onu, int link) { return bm_onu_link_state(onu, link); }
int bm_dpi_onu_link_llid(int onu, int link) { return bm_onu_link_llid(onu, link); }
long long bm_dpi_onu_link_mac(int onu, int link) { return (long long)bm_onu_link_mac(onu, link); }
int bm_dpi_onu_link_queue(int onu, int link) { return bm_onu_link_queue(onu, link); }
int bm_dpi_onu_count(int onu, int what) { return bm_onu_count(onu, what); }
void bm_dpi_onu_dereg(int onu, int link) { bm_onu_deregister_request(onu, link); }
void bm_dpi_onu_wrong_llid(int onu, int link, int count) { bm_onu_wrong_llid(onu, link, count); }
void bm_dpi_onu_overrun(int onu, int tq) { bm_onu_overrun(onu, tq); }
void bm_dpi_onu_fire_early(int onu, long long bits) { bm_onu_fire_early(onu, bits); }
void bm_dpi_onu_report_last(int onu, int on) { bm_onu_report_last(onu, on); }

/* ONU clock at ONU line bit t, in line bits past the clock's zero modulo 2^32 TQ */
int bm_dpi_onu_clock(int onu, long long t, int *tq, int *bits) {
  uint32_t whole;
  int rest;
  if (!bm_onu_clock(onu, t, &whole, &rest)) return 0;
  *tq = (int)whole;
  *bits = rest;
  return 1;
}

/* BURSTS */

/* what: 0 ONU, 1 link, 2 discovery, 3 LLID, 4 timestamp, 5 client frames,
   6 data blocks, 7 MPCP frames, 8 grant TQ, 9 grant start, 10 first MPCP opcode,
   11 REPORT queued bytes (-1 without a REPORT), 12 second MPCP opcode */
int bm_dpi_burst_info(int id, int what) {
  const bm_burst_t *b = bm_burst(id);
  if (!b) return -1;
  switch (what) {
    case 0: return b->onu;
    case 1: return b->link;
    case 2: return b->disc;
    case 3: return b->llid;
    case 4: return (int)b->ts;
    case 5: return b->nframes;
    case 6: return b->data_blocks;
    case 7: return b->nmpcp;
    case 8: return b->grant_tq;
    case 9: return (int)b->grant_start;
    case 10: return b->nmpcp ? b->mpcp_kind[0] : 0;
    case 11: return b->report_bytes > 0x7FFFFFFF ? 0x7FFFFFFF : (int)b->report_bytes;
    case 12: return b->nmpcp > 1 ? b->mpcp_kind[1] : 0;
    case 13: return b->rate_1g;
    case 14: return b->fec;
    case 15: return b->nframes_1g;
    case 16: return b->line_bytes;
    case 17: return b->nmpcp > 2 ? b->mpcp_kind[2] : 0;
    default: return -1;
  }
}

/* what: 0 ONU start bit, 1 delimiter offset, 2 length in bits, 3 OLT start bit,
   4 length in UI at 1.25 Gb/s */
long long bm_dpi_burst_long(int id, int what) {
  const bm_burst_t *b = bm_burst(id);
  if (!b) return -1;
  switch (what) {
    case 0: return b->onu_start;
    case 1: return b->bd_offset;
    case 2: return b->bits;
    case 3: return b->olt_start;
    case 4: return b->ui;
    default: return -1;
  }
}

int bm_dpi_burst_frame(int id, int index) {
  const bm_burst_t *b = bm_burst(id);
  if (!b || !b->frame_ids || index < 0 || index >= b->nframes) return -1;
  return b->frame_ids[index];
}

/* 1 when client frame index went out with another link's LLID */
int bm_dpi_burst_frame_wrong_llid(int id, int index) {
  const bm_burst_t *b = bm_burst(id);
  if (!b || !b->frame_wrong_llid || index < 0 || index >= b->nframes) return 0;
  return b->frame_wrong_llid[index];
}

void bm_dpi_burst_corrupt(int id, long long bit) { bm_burst_corrupt(id, bit); }

int bm_dpi_burst_block_set(int id, int index, int sh, long long pl) {
  return bm_burst_block_set(id, index, sh, (uint64_t)pl);
}

/* Data block index of a 10G burst before scrambling: returns its payload and
   sets sh, which is -1 when there is no such block */
long long bm_dpi_burst_block(int id, int index, int *sh) {
  bm_blk_t blk;
  if (!bm_burst_block(id, index, &blk)) {
    *sh = -1;
    return 0;
  }
  *sh = blk.sh;
  return (long long)blk.pl;
}

/* The characters of one block as a bit per kind (1 << BM_CH_*), 0 for a
   block that does not decode */
int bm_dpi_block_kinds(int sh, long long pl) {
  bm_blk_t blk = {(uint8_t)sh, (uint64_t)pl};
  uint8_t kind[8], byte[8];
  if (!bm_decode_block(blk, kind, byte)) return 0;
  int kinds = 0;
  for (int i = 0; i < 8; i++) kinds |= 1 << kind[i];
  return kinds;
}

/* Frame index of a 1G burst, MPCP frames first. what: 0 start code-group from
   laser on, 1 length with FCS, 2 FEC, 3 timestamp of an MPCP frame */
int bm_dpi_burst1g_frame(int id, int index, int what) {
  const bm_burst_t *b = bm_burst(id);
  if (!b || !b->frame_start || index < 0 || index >= b->nframes_1g) return -1;
  switch (what) {
    case 0: return b->frame_start[index];
    case 1: return b->frame_len[index];
    case 2: return b->frame_fec[index];
    case 3: return index < b->nmpcp ? (int)b->frame_ts[index] : -1;
    default: return -1;
  }
}

int bm_dpi_burst1g_fault(int id, int pos, int kind, int value) { return bm_burst1g_fault(id, pos, kind, value); }

int bm_dpi_burst1g_symbol(int id, int pos) { return bm_burst1g_symbol(id, pos); }

int bm_dpi_burst1g_bit_errors(int id, int from, double ratio, long long seed) {
  return bm_burst1g_bit_errors(id, from, ratio, (uint64_t)seed);
}

int bm_dpi_line1g_groups(int len, int fec) { return bm_line1g_groups(len, fec); }

void bm_dpi_burst_drop_ebd(int id) { bm_burst_drop_ebd(id); }

/* UPSTREAM LINE */

int bm_dpi_us_place(int id, long long t) { return bm_us_place(id, t); }

void bm_dpi_us_word(long long cycle, svBitVecVal *word, svBit *sd) {
  uint64_t words[3];
  int detect;
  bm_us_word(cycle, words, &detect);
  words_to_vec(words, 132, word);
  *sd = (svBit)detect;
}

void bm_dpi_us_retire(long long cycle) { bm_us_retire(cycle); }

void bm_dpi_us1g_word(long long cycle, svBitVecVal *word, svBit *sd) {
  uint16_t bits;
  int detect;
  bm_us1g_word(cycle, &bits, &detect);
  word[0] = bits;
  *sd = (svBit)detect;
}

long long bm_dpi_us1g_slot(int id, long long n) { return bm_us1g_slot(id, n); }

/* ARITHMETIC */

int bm_dpi_report_grant_tq(int bytes, int laser_on, int sync_time) {
  return bm_grant_tq(bm_report_blocks((uint32_t)bytes), laser_on, sync_time);
}

int bm_dpi_fec_overhead(int phase, int blocks) { return bm_fec_overhead(phase, blocks); }

double bm_dpi_ds_bound_cycles(long long frame_bytes, long long frames) {
  return bm_ds_bound_cycles(frame_bytes, frames);
}

int bm_dpi_crc8_llid(int llid) { return bm_preamble_crc8((uint16_t)llid); }

/* 1.25 GB/S CODECS */

int bm_dpi_8b10b_encode(int value, int control, int *rd) { return bm_8b10b_encode((uint8_t)value, control, rd); }

int bm_dpi_8b10b_decode(int group, int *rd, int *control, int *violation, int *disparity_error) {
  return bm_8b10b_decode(group, rd, control, violation, disparity_error);
}

/* Blocks hold byte i in bits [8i+7:8i], data first, then parity */
int bm_dpi_rs1g_encode(int length, const svBitVecVal *data, svBitVecVal *parity) {
  uint8_t bytes[BM_RS1G_K], out[BM_RS1G_PAR];
  memset(out, 0, sizeof out);
  vec_to_bytes(data, BM_RS1G_K, bytes);
  if (length >= 1 && length <= BM_RS1G_K) bm_rs1g_encode(bytes, length, out);
  bytes_to_vec(out, BM_RS1G_PAR, parity);
  return length >= 1 && length <= BM_RS1G_K ? 0 : -1;
}

int bm_dpi_rs1g_decode(int length, const svBitVecVal *received, svBitVecVal *corrected) {
  uint8_t bytes[BM_RS_N];
  vec_to_bytes(received, BM_RS_N, bytes);
  int count = bm_rs1g_decode(bytes, length);
  bytes_to_vec(bytes, BM_RS_N, corrected);
  return count;
}

int bm_dpi_selftest(const char *cases_dir, const char *generated_dir) {
  return bm_selftest(cases_dir, generated_dir);
}

#ifdef __cplusplus
}
#endif
