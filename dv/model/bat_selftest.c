#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bat_8b10b.h"
#include "bat_line.h"
#include "bat_selftest.h"

static int failures, checks;

#define CHECK(cond, ...)                 \
  do {                                   \
    checks++;                            \
    if (!(cond)) {                       \
      failures++;                        \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);               \
      printf("\n");                      \
    }                                    \
  } while (0)

static int parse_hex(const char *text, uint8_t *out, int max) {
  int n = 0;
  while (text[0] && text[1] && n < max) {
    unsigned v;
    if (sscanf(text, "%2x", &v) != 1) break;
    out[n++] = (uint8_t)v;
    text += 2;
  }
  return n;
}

static bm_blk_t parse_block(const char *text) {
  bm_blk_t b;
  char hi[2] = {text[0], 0};
  b.sh = 0;
  unsigned top = (unsigned)strtoul(hi, NULL, 16);
  uint64_t low = strtoull(text + 1, NULL, 16);
  /* 17 hex digits: bits [65:64] in the first, [63:0] after */
  b.sh = (uint8_t)(low & 3);
  b.pl = (low >> 2) | (uint64_t)top << 62;
  return b;
}

/* CHECKSUMS */

static void test_crc(const char *dir) {
  CHECK(bm_preamble_crc8(0x0000) == 0xE0, "CRC-8 of LLID 0 is %02x", bm_preamble_crc8(0));
  CHECK(bm_preamble_crc8(0x7FFF) == 0xD1, "CRC-8 of the broadcast LLID is %02x", bm_preamble_crc8(0x7FFF));

  char path[512];
  snprintf(path, sizeof path, "%s/frames_fcs.txt", dir);
  FILE *f = fopen(path, "r");
  CHECK(f != NULL, "cannot open %s", path);
  if (!f) return;
  static char line[10000], hex[9000];
  static uint8_t data[4500];
  int cases = 0;
  while (fgets(line, sizeof line, f)) {
    unsigned expected;
    if (sscanf(line, "%8999s %x", hex, &expected) != 2) continue;
    int len = parse_hex(hex, data, sizeof data);
    CHECK(bm_crc32(data, (size_t)len) == expected, "CRC-32 of a %d-byte frame", len);
    cases++;
  }
  fclose(f);
  CHECK(cases > 0, "no FCS cases");
}

static void test_mpcp(const char *dir) {
  char path[512];
  snprintf(path, sizeof path, "%s/frames_mpcp.txt", dir);
  FILE *f = fopen(path, "r");
  CHECK(f != NULL, "cannot open %s", path);
  if (!f) return;
  char line[1024], fields_hex[128], frame_hex[256];
  unsigned long long sa;
  unsigned opcode, ts;
  int cases = 0;
  while (fgets(line, sizeof line, f)) {
    if (sscanf(line, "%llx %u %x %127s %255s", &sa, &opcode, &ts, fields_hex, frame_hex) != 5) continue;
    uint8_t fields[64], expected[60], built[60];
    int nfields = parse_hex(fields_hex, fields, sizeof fields);
    parse_hex(frame_hex, expected, 60);
    bm_mpcp_build(built, sa, (uint16_t)opcode, ts, fields, nfields);
    CHECK(memcmp(built, expected, 60) == 0, "MPCP opcode %u frame differs from scapy's", opcode);
    cases++;
  }
  fclose(f);
  CHECK(cases > 0, "no MPCP cases");
}

/* RS CODEC */

static void test_rs(const char *dir) {
  char path[512];
  snprintf(path, sizeof path, "%s/rs_cases.txt", dir);
  FILE *f = fopen(path, "r");
  CHECK(f != NULL, "cannot open %s", path);
  if (!f) return;
  static char line[20000];
  int encodes = 0, decodes = 0, blocks = 0, beyond = 0;
  while (fgets(line, sizeof line, f)) {
    char *save = NULL;
    char *kind = strtok_r(line, " \n", &save);
    if (!kind) continue;
    if (kind[0] == 'E') {
      uint8_t msg[BM_RS_K], parity[BM_RS_PAR], expected[BM_RS_PAR];
      parse_hex(strtok_r(NULL, " \n", &save), msg, BM_RS_K);
      parse_hex(strtok_r(NULL, " \n", &save), expected, BM_RS_PAR);
      bm_rs_encode(msg, parity);
      CHECK(memcmp(parity, expected, BM_RS_PAR) == 0, "parity differs from galois");
      encodes++;
    } else if (kind[0] == 'D') {
      int length = atoi(strtok_r(NULL, " \n", &save));
      int errors = atoi(strtok_r(NULL, " \n", &save));
      uint8_t cw[BM_RS_N], expected[BM_RS_N];
      parse_hex(strtok_r(NULL, " \n", &save), cw, BM_RS_N);
      char *result = strtok_r(NULL, " \n", &save);
      int first = BM_RS_N - length;
      int corrected = bm_rs_decode(cw, first);
      if (strcmp(result, "FAIL") == 0) {
        CHECK(corrected < 0, "%d errors: galois fails, the model corrects %d", errors, corrected);
      } else {
        parse_hex(result, expected, BM_RS_N);
        if (errors <= 16) {
          CHECK(corrected == errors, "%d errors: model corrected %d", errors, corrected);
          CHECK(memcmp(cw, expected, BM_RS_N) == 0, "%d errors: corrected word differs", errors);
        } else {
          CHECK(corrected < 0 || memcmp(cw, expected, BM_RS_N) == 0,
                "%d errors: model and galois disagree", errors);
        }
      }
      if (errors > 16) beyond++;
      decodes++;
    } else if (kind[0] == 'B') {
      int k = atoi(strtok_r(NULL, " \n", &save));
      bm_blk_t data[BM_CW_DATA], par[BM_CW_PAR], expected[BM_CW_PAR];
      for (int i = 0; i < k; i++) data[i] = parse_block(strtok_r(NULL, " \n", &save));
      for (int q = 0; q < BM_CW_PAR; q++) expected[q] = parse_block(strtok_r(NULL, " \n", &save));
      bm_cw_encode(data, k, par);
      int same = 1;
      for (int q = 0; q < BM_CW_PAR; q++) same &= par[q].sh == expected[q].sh && par[q].pl == expected[q].pl;
      CHECK(same, "k=%d parity blocks differ from the galois mapping", k);

      /* Errors only in parity, then in data, corrected through the mapping */
      bm_blk_t work[BM_CW_DATA], damaged[BM_CW_PAR];
      memcpy(work, data, sizeof(bm_blk_t) * (size_t)k);
      memcpy(damaged, par, sizeof damaged);
      damaged[1].pl ^= 0xFF00FF00FF00FF00ull;
      damaged[3].pl ^= 0x1ull;
      int n = bm_cw_decode(work, k, damaged);
      CHECK(n == 5 && memcmp(work, data, sizeof(bm_blk_t) * (size_t)k) == 0, "k=%d parity-only errors: %d", k, n);
      work[0].pl ^= 0x8000000000000001ull;
      work[k - 1].sh ^= 3;
      n = bm_cw_decode(work, k, par);
      int equal = 1;
      for (int i = 0; i < k; i++) equal &= work[i].sh == data[i].sh && work[i].pl == data[i].pl;
      CHECK(n >= 2 && equal, "k=%d data errors: %d", k, n);
      blocks++;
    }
  }
  fclose(f);
  CHECK(encodes > 0 && decodes > 0 && blocks > 0 && beyond > 0, "RS cases missing");
  printf("rs: %d encode, %d decode (%d beyond t), %d mapping cases\n", encodes, decodes, beyond, blocks);
}

/* RS(255,239) AGAINST GALOIS */

static void test_rs1g(const char *dir) {
  char path[512];
  snprintf(path, sizeof path, "%s/rs1g_cases.txt", dir);
  FILE *f = fopen(path, "r");
  CHECK(f != NULL, "cannot open %s", path);
  if (!f) return;
  static char line[8000];
  int blocks = 0, clean = 0, correctable = 0, beyond = 0, outside = 0, shortened = 0, parity_only = 0;
  int miscorrected = 0;
  while (fgets(line, sizeof line, f)) {
    if (line[0] == '#') continue;
    char *save = NULL;
    char *field = strtok_r(line, " \n", &save);
    if (!field) continue;
    int length = atoi(field);
    int errors = atoi(strtok_r(NULL, " \n", &save));
    char *positions = strtok_r(NULL, " \n", &save);
    char *codeword_hex = strtok_r(NULL, " \n", &save);
    char *received_hex = strtok_r(NULL, " \n", &save);
    char *count_text = strtok_r(NULL, " \n", &save);
    char *corrected_hex = strtok_r(NULL, " \n", &save);
    int size = length + BM_RS1G_PAR;
    CHECK(length >= 1 && length <= BM_RS1G_K && corrected_hex, "unreadable RS(255,239) case");
    if (length < 1 || length > BM_RS1G_K || !corrected_hex) continue;

    uint8_t codeword[BM_RS_N], received[BM_RS_N], expected[BM_RS_N], block[BM_RS_N], parity[BM_RS1G_PAR];
    parse_hex(codeword_hex, codeword, size);
    parse_hex(received_hex, received, size);
    int count = atoi(count_text);
    if (count >= 0) parse_hex(corrected_hex, expected, size);

    bm_rs1g_encode(codeword, length, parity);
    CHECK(memcmp(parity, codeword + length, BM_RS1G_PAR) == 0, "%d-byte block: parity differs from galois", length);

    memcpy(block, received, (size_t)size);
    int corrected = bm_rs1g_decode(block, length);
    CHECK(corrected == count, "%d-byte block, %d errors: model corrected %d, galois %d", length, errors, corrected,
          count);
    if (count >= 0)
      CHECK(memcmp(block, expected, (size_t)size) == 0, "%d-byte block, %d errors: correction differs from galois",
            length, errors);
    else
      CHECK(memcmp(block, received, (size_t)size) == 0, "%d-byte block, %d errors: failed block was changed", length,
            errors);
    if (errors <= BM_RS1G_PAR / 2)
      CHECK(corrected == errors && memcmp(block, codeword, (size_t)size) == 0,
            "%d-byte block, %d errors not corrected", length, errors);

    int in_parity = errors > 0;
    for (char *p = positions; errors && p && *p; p = strchr(p, ',') ? strchr(p, ',') + 1 : NULL)
      in_parity &= atoi(p) >= length;
    blocks++;
    clean += errors == 0;
    correctable += errors > 0 && errors <= BM_RS1G_PAR / 2;
    beyond += errors > BM_RS1G_PAR / 2 && errors <= 12;
    outside += errors > 12;
    miscorrected += errors > BM_RS1G_PAR / 2 && count >= 0;
    shortened += length < BM_RS1G_K;
    parity_only += in_parity;
  }
  fclose(f);
  CHECK(clean && correctable && beyond && outside && shortened && parity_only, "RS(255,239) cases missing in %s",
        path);
  printf("rs1g: %d blocks (%d clean, %d with 1 to 8 errors, %d with 9 to 12, %d nearest a codeword outside the "
         "block, %d corrected past 8, %d shortened, %d with errors only in parity)\n",
         blocks, clean, correctable, beyond, outside, miscorrected, shortened, parity_only);
}

/* 8B/10B AGAINST THE CODE'S PROPERTIES */

#define CODE_VALUES 268

static int code_value(int index, int *control) {
  static const uint8_t specials[12] = {0x1C, 0x3C, 0x5C, 0x7C, 0x9C, 0xBC, 0xDC, 0xFC, 0xF7, 0xFB, 0xFD, 0xFE};
  *control = index >= 256;
  return *control ? specials[index - 256] : index;
}

static int is_comma_group(int byte, int control) { return control && (byte == 0x3C || byte == 0xBC || byte == 0xFC); }

static int longest_run(uint32_t bits, int width) {
  int longest = 0, run = 0;
  for (int i = 0; i < width; i++) {
    run = i && ((bits >> i) & 1) == ((bits >> (i - 1)) & 1) ? run + 1 : 1;
    if (run > longest) longest = run;
  }
  return longest;
}

/* Offsets at which a run of exactly five starts */
static uint32_t five_runs(uint32_t bits, int width) {
  uint32_t found = 0;
  for (int start = 0, i = 1; i <= width; i++)
    if (i == width || ((bits >> i) & 1) != ((bits >> (i - 1)) & 1)) {
      if (i - start == 5) found |= 1u << start;
      start = i;
    }
  return found;
}

/* Offsets of the seven-bit comma 0011111 or 1100000, first bit sent first */
static uint32_t comma_offsets(uint32_t bits, int width) {
  uint32_t found = 0;
  for (int o = 0; o + 7 <= width; o++) {
    uint32_t seven = (bits >> o) & 0x7F;
    if (seven == 0x7C || seven == 0x03) found |= 1u << o;
  }
  return found;
}

static void test_8b10b(void) {
  int groups[CODE_VALUES][2], after[CODE_VALUES][2];
  int controls = 0, failed = 0;
  for (int byte = 0; byte < 256; byte++) {
    int rd = -1;
    controls += bm_8b10b_encode((uint8_t)byte, 1, &rd) >= 0;
  }
  CHECK(controls == 12, "%d control code-groups, 12 expected", controls);

  /* Every value in both columns */
  for (int index = 0; index < CODE_VALUES; index++)
    for (int column = 0; column < 2; column++) {
      int control, rd_in = column ? 1 : -1, rd = rd_in;
      int byte = code_value(index, &control);
      int group = bm_8b10b_encode((uint8_t)byte, control, &rd);
      groups[index][column] = group;
      after[index][column] = rd;
      if (group < 0) {
        failed++;
        continue;
      }
      int six = group & 0x3F, four = group >> 6;
      int d6 = bm_8b10b_disparity(six, 6), d4 = bm_8b10b_disparity(four, 4), d10 = d6 + d4;
      int rd6 = d6 ? d6 / 2 : rd_in;
      int ok = (d6 == 0 || d6 == -2 * rd_in) && (d4 == 0 || d4 == -2 * rd6) && (d10 == 0 || d10 == -2 * rd_in);
      ok &= rd == (d10 ? d10 / 2 : rd_in);
      ok &= (six != 0x38 || rd_in > 0) && (six != 0x07 || rd_in < 0);
      ok &= (four != 0xC || rd6 > 0) && (four != 0x3 || rd6 < 0);
      ok &= longest_run((uint32_t)group, 10) <= 5;
      uint32_t commas = comma_offsets((uint32_t)group, 10);
      ok &= is_comma_group(byte, control) ? commas == 1 : commas == 0;

      int back_rd = rd_in, back_control, violation, disparity_error;
      int back = bm_8b10b_decode(group, &back_rd, &back_control, &violation, &disparity_error);
      ok &= back == byte && back_control == control && !violation && !disparity_error && back_rd == rd;
      if (!ok) failed++;
    }
  CHECK(failed == 0, "%d code-groups break the disparity, run, comma or round-trip rules", failed);

  /* A code-group sent in the other column is a disparity error, and the
     running disparity still follows the code-group received */
  failed = 0;
  for (int index = 0; index < CODE_VALUES; index++)
    for (int column = 0; column < 2; column++) {
      int control, rd = column ? -1 : 1, back_control, violation, disparity_error;
      int byte = code_value(index, &control);
      int back = bm_8b10b_decode(groups[index][column], &rd, &back_control, &violation, &disparity_error);
      int differs = groups[index][0] != groups[index][1];
      if (back != byte || violation || disparity_error != differs || (differs && rd != after[index][column])) failed++;
    }
  CHECK(failed == 0, "%d code-groups of the wrong column are not reported as disparity errors", failed);

  /* Adjacent pairs. A run of five starts only at bit g, or at bit c of a K28
     code-group, and no comma straddles the boundary unless K28.7 comes first. */
  failed = 0;
  for (int first = 0; first < CODE_VALUES; first++)
    for (int column = 0; column < 2; column++) {
      int first_control, second_control;
      int first_byte = code_value(first, &first_control);
      int next = after[first][column] > 0;
      for (int second = 0; second < CODE_VALUES; second++) {
        int second_byte = code_value(second, &second_control);
        uint32_t pair = (uint32_t)groups[first][column] | (uint32_t)groups[second][next] << 10;
        uint32_t expected = (is_comma_group(first_byte, first_control) ? 1u : 0) |
                            (is_comma_group(second_byte, second_control) ? 1u << 10 : 0);
        int k28_7 = first_control && first_byte == 0xFC;
        uint32_t fives = 1u << 7 | ((first_byte & 31) == 28 ? 1u << 2 : 0) | ((second_byte & 31) == 28 ? 1u << 12 : 0);
        if (longest_run(pair, 20) > 5 || (five_runs(pair, 20) & ~fives & 0xFFF) ||
            (!k28_7 && comma_offsets(pair, 20) != expected))
          failed++;
      }
    }
  CHECK(failed == 0, "%d code-group pairs break the run or comma rules", failed);

  /* Invalid patterns are code violations */
  int valid = 0;
  failed = 0;
  for (int group = 0; group < 1024; group++) {
    int rd = -1, control, violation, disparity_error;
    bm_8b10b_decode(group, &rd, &control, &violation, &disparity_error);
    int d6 = bm_8b10b_disparity(group & 0x3F, 6), d4 = bm_8b10b_disparity(group >> 6, 4);
    int bad = d6 < -2 || d6 > 2 || d4 < -2 || d4 > 2 || d6 + d4 < -2 || d6 + d4 > 2 ||
              longest_run((uint32_t)group, 10) > 5;
    if (bad && !violation) failed++;
    valid += !violation;
  }
  CHECK(failed == 0, "%d invalid patterns decoded as data", failed);

  /* Special code-groups of the 1.25 Gb/s line, written a to j */
  static const struct {
    uint8_t byte;
    const char *negative, *positive;
  } specials[6] = {
      {0xBC, "0011111010", "1100000101"}, {0xFB, "1101101000", "0010010111"}, {0x5C, "0011110101", "1100001010"},
      {0xFD, "1011101000", "0100010111"}, {0xF7, "1110101000", "0001010111"}, {0xFE, "0111101000", "1000010111"},
  };
  failed = 0;
  for (int i = 0; i < 6; i++)
    for (int column = 0; column < 2; column++) {
      const char *text = column ? specials[i].positive : specials[i].negative;
      int expected = 0, rd = column ? 1 : -1;
      for (int bit = 0; bit < 10; bit++) expected |= (text[bit] == '1') << bit;
      if (bm_8b10b_encode(specials[i].byte, 1, &rd) != expected) failed++;
    }
  CHECK(failed == 0, "%d special code-groups differ from the line format", failed);

  /* A random stream keeps its digital sum within 3 of zero */
  uint64_t rng = 11;
  int tx_rd = -1, rx_rd = -1, sum = -1, widest = 0, longest = 0, run = 0, last_bit = -1;
  failed = 0;
  for (int n = 0; n < 20000; n++) {
    int control, index = (int)bm_rand_range(&rng, 0, CODE_VALUES + 255);
    int byte = code_value(index >= CODE_VALUES ? index - CODE_VALUES : index, &control);
    int group = bm_8b10b_encode((uint8_t)byte, control, &tx_rd);
    for (int i = 0; i < 10; i++) {
      int bit = (group >> i) & 1;
      sum += bit ? 1 : -1;
      if (abs(sum) > widest) widest = abs(sum);
      run = bit == last_bit ? run + 1 : 1;
      if (run > longest) longest = run;
      last_bit = bit;
    }
    int back_control, violation, disparity_error;
    int back = bm_8b10b_decode(group, &rx_rd, &back_control, &violation, &disparity_error);
    if (back != byte || back_control != control || violation || disparity_error || sum != tx_rd || rx_rd != tx_rd)
      failed++;
  }
  CHECK(failed == 0 && widest <= 3 && longest <= 5, "stream: %d bad code-groups, digital sum %d, run %d", failed,
        widest, longest);
  printf("8b10b: %d values in both columns, %d valid code-groups, %d pairs\n", CODE_VALUES, valid,
         2 * CODE_VALUES * CODE_VALUES);
}

/* SCRAMBLER AND 64B/66B */

static void test_scrambler(void) {
  uint64_t tx = (1ull << 58) - 1, rx = 0x123456789ull, rng = 7;
  int ok = 1;
  for (int i = 0; i < 100; i++) {
    uint64_t word = bm_rand(&rng);
    uint64_t back = bm_descramble(&rx, bm_scramble(&tx, word));
    if (i > 0 && back != word) ok = 0;
  }
  CHECK(ok, "descrambler does not follow the scrambler");

  tx = (1ull << 58) - 1;
  uint64_t zero = bm_scramble(&tx, 0);
  CHECK(zero != 0, "scrambled zeros from all ones must not be zero");
}

static void test_blocks(void) {
  uint8_t kind[8], byte[8], k2[8], b2[8];
  bm_blk_t blk;
  for (int t = 0; t < 8; t++) {
    for (int i = 0; i < 8; i++) {
      kind[i] = i < t ? BM_CH_DATA : i == t ? BM_CH_TERM : BM_CH_IDLE;
      byte[i] = i < t ? (uint8_t)(0x10 + i) : 0;
    }
    CHECK(bm_encode_block(kind, byte, &blk), "terminate %d not encoded", t);
    CHECK(bm_decode_block(blk, k2, b2) && memcmp(k2, kind, 8) == 0 && memcmp(b2, byte, 8) == 0,
          "terminate %d round trip", t);
  }
  memset(kind, BM_CH_DATA, 8);
  kind[0] = BM_CH_START;
  for (int i = 0; i < 8; i++) byte[i] = (uint8_t)(i ? 0x50 + i : 0);
  CHECK(bm_encode_block(kind, byte, &blk) && (blk.pl & 0xFF) == 0x78, "start at 0");
  for (int i = 0; i < 8; i++) kind[i] = i < 4 ? BM_CH_IDLE : i == 4 ? BM_CH_START : BM_CH_DATA;
  for (int i = 0; i < 5; i++) byte[i] = 0;
  CHECK(bm_encode_block(kind, byte, &blk) && (blk.pl & 0xFF) == 0x33, "start at 4");
  CHECK(bm_decode_block(blk, k2, b2) && memcmp(k2, kind, 8) == 0 && memcmp(b2, byte, 8) == 0, "start at 4 round trip");
  memset(kind, BM_CH_ERROR, 8);
  CHECK(bm_encode_block(kind, byte, &blk) && bm_decode_block(blk, k2, b2) && k2[3] == BM_CH_ERROR, "error block");
  blk.sh = 0;
  CHECK(!bm_decode_block(blk, k2, b2), "header 00 accepted as a block");
}

/* ARITHMETIC */

static void test_arithmetic(void) {
  CHECK(bm_fec_overhead(0, 26) == 0 && bm_fec_overhead(0, 27) == 4 && bm_fec_overhead(26, 1) == 4 &&
            bm_fec_overhead(26, 254) == 40,
        "FEC_Overhead");
  /* REPORT-only burst: 11 data blocks, 17 line blocks, 7 TQ */
  CHECK(bm_report_blocks(0) == 11 && bm_grant_blocks(11) == 17 && bm_grant_tq(11, 32, 50) == 89,
        "REPORT-only grant is %d TQ", bm_grant_tq(11, 32, 50));
  CHECK(bm_grant_blocks(27) == 33 && bm_grant_blocks(28) == 38, "codeword count");
  CHECK(bm_max_data_blocks(89, 32, 50) == 11, "largest burst in 89 TQ is %d blocks",
        bm_max_data_blocks(89, 32, 50));

  /* Mirror: 27 kept blocks then 4 idles are deleted */
  bm_mirror_t m = {0, 0};
  for (int i = 0; i < 27; i++) bm_mirror_block(&m, 0);
  CHECK(m.phase == 0 && m.deficit == 4, "mirror after a codeword");
  for (int i = 0; i < 4; i++) bm_mirror_block(&m, 1);
  CHECK(m.phase == 0 && m.deficit == 0, "mirror after deletions");

  double bound = bm_ds_bound_bytes_per_cycle();
  CHECK(bound > 13.93 && bound < 13.94, "bound %f", bound);
}

/* DOWNSTREAM RECEIVER AGAINST A SIMPLE TRANSMITTER */

typedef struct {
  bm_blk_t data[BM_CW_DATA];
  int count;
  uint64_t scrambler;
  uint64_t pending[6];
  int npending;
  int64_t cycle;
} ds_tx_t;

static void tx_word(ds_tx_t *tx, bm_blk_t blk) {
  uint64_t word[3] = {0, 0, 0};
  int slot = tx->npending;
  tx->pending[2 * slot] = blk.sh | blk.pl << 2;
  tx->pending[2 * slot + 1] = blk.pl >> 62;
  if (++tx->npending < 2) return;
  /* two blocks: 66 bits each into 132 */
  uint8_t bytes[24];
  memset(bytes, 0, sizeof bytes);
  bm_bits_put(bytes, 0, tx->pending[0], 64);
  bm_bits_put(bytes, 64, tx->pending[1], 2);
  bm_bits_put(bytes, 66, tx->pending[2], 64);
  bm_bits_put(bytes, 130, tx->pending[3], 2);
  memcpy(word, bytes, 24);
  bm_ds_push(tx->cycle++, word);
  tx->npending = 0;
}

static void tx_block(ds_tx_t *tx, bm_blk_t blk) {
  blk.pl = bm_scramble(&tx->scrambler, blk.pl);
  tx->data[tx->count++] = blk;
  tx_word(tx, blk);
  if (tx->count == BM_CW_DATA) {
    bm_blk_t par[BM_CW_PAR];
    bm_cw_encode(tx->data, BM_CW_DATA, par);
    for (int q = 0; q < BM_CW_PAR; q++) tx_word(tx, par[q]);
    tx->count = 0;
  }
}

static void tx_frame(ds_tx_t *tx, uint16_t llid, const uint8_t *data, int len, int lane4) {
  uint8_t kind[8], byte[8], chars_kind[2400], chars_byte[2400];
  int n = 0;
  if (lane4)
    for (int i = 0; i < 4; i++) chars_kind[n] = BM_CH_IDLE, chars_byte[n++] = 0x07;
  uint8_t pre[8] = {0xFB, 0x55, 0xD5, 0x55, 0x55, (uint8_t)(llid >> 8), (uint8_t)llid, bm_preamble_crc8(llid)};
  chars_kind[n] = BM_CH_START, chars_byte[n++] = pre[0];
  for (int i = 1; i < 8; i++) chars_kind[n] = BM_CH_DATA, chars_byte[n++] = pre[i];
  for (int i = 0; i < len; i++) chars_kind[n] = BM_CH_DATA, chars_byte[n++] = data[i];
  uint32_t fcs = bm_crc32(data, (size_t)len);
  for (int i = 0; i < 4; i++) chars_kind[n] = BM_CH_DATA, chars_byte[n++] = (uint8_t)(fcs >> (8 * i));
  chars_kind[n] = BM_CH_TERM, chars_byte[n++] = 0xFD;
  while (n % 8) chars_kind[n] = BM_CH_IDLE, chars_byte[n++] = 0x07;
  for (int b = 0; b < n; b += 8) {
    memcpy(kind, chars_kind + b, 8);
    memcpy(byte, chars_byte + b, 8);
    bm_blk_t blk;
    CHECK(bm_encode_block(kind, byte, &blk), "transmitter block not encodable");
    tx_block(tx, blk);
  }
}

static void test_ds_receiver(void) {
  ds_tx_t tx;
  memset(&tx, 0, sizeof tx);
  tx.scrambler = (1ull << 58) - 1;
  bm_ds_reset();
  uint8_t idle_kind[8], idle_byte[8];
  memset(idle_kind, BM_CH_IDLE, 8);
  memset(idle_byte, 0x07, 8);
  bm_blk_t idle;
  bm_encode_block(idle_kind, idle_byte, &idle);
  for (int i = 0; i < 3; i++) tx_block(&tx, idle);

  uint64_t rng = 99;
  int ids[40];
  for (int i = 0; i < 40; i++) {
    ids[i] = bm_frame_new((int)bm_rand_range(&rng, 60, 1996), bm_rand(&rng));
    tx_frame(&tx, (uint16_t)(i == 5 ? BM_LLID_BCAST : i), bm_frame_data(ids[i]), bm_frame_len(ids[i]), i & 1);
    for (int g = (int)bm_rand_range(&rng, 1, 3); g > 0; g--) tx_block(&tx, idle);
  }
  for (int i = 0; i < 70; i++) tx_block(&tx, idle);

  bm_ds_frame_t frame;
  int got = 0;
  while (bm_ds_pop(&frame)) {
    int ok = got < 40 && frame.len == bm_frame_len(ids[got]) &&
             memcmp(frame.data, bm_frame_data(ids[got]), (size_t)frame.len) == 0 && frame.fcs_ok &&
             frame.crc8_ok && frame.preamble_ok && !frame.error &&
             frame.llid == (got == 5 ? BM_LLID_BCAST : got) && frame.s_lane == (got & 1 ? 4 : 0);
    CHECK(ok, "downstream frame %d not recovered", got);
    got++;
  }
  const bm_ds_stats_t *s = bm_ds_stats();
  CHECK(got == 40, "downstream receiver recovered %d of 40 frames", got);
  CHECK(s->cw_failed == 0 && s->code_errors == 0 && s->sync_losses == 0, "downstream receiver errors");
  printf("ds receiver: %d frames, %lld codewords\n", got, (long long)s->codewords);
}

/* ONU BURSTS AGAINST AN INDEPENDENT PARSER */

static int get_bit(const uint8_t *buf, int64_t pos) { return (buf[pos / 8] >> (pos % 8)) & 1; }

static bm_blk_t read_block(const uint8_t *buf, int64_t pos) {
  bm_blk_t b = {0, 0};
  b.sh = (uint8_t)(get_bit(buf, pos) | get_bit(buf, pos + 1) << 1);
  for (int i = 0; i < 64; i++) b.pl |= (uint64_t)get_bit(buf, pos + 2 + i) << i;
  return b;
}

static int parse_burst(const bm_burst_t *b, int *frame_ids, int *nmpcp, uint32_t *report, int flip) {
  const bm_blk_t bd = {0, 0xD48AEA917A671F94ull}; /* BURST_DELIM >> 2 */
  int64_t pos = -1;
  for (int64_t p = 0; p + 66 <= b->bits; p++) {
    bm_blk_t w = read_block(b->line, p);
    if (w.sh == (bd.sh & 3) && w.pl == bd.pl) {
      pos = p;
      break;
    }
  }
  if (pos < 0) return -1;
  CHECK(pos == b->bd_offset, "delimiter at %lld, expected %lld", (long long)pos, (long long)b->bd_offset);
  pos += 66;
  int64_t remaining = (b->bits - pos) / 66 - 1;
  bm_blk_t ebd = read_block(b->line, b->bits - 66);
  CHECK(ebd.sh == 2 && ebd.pl == 0x8B38DE6EC59F2901ull, "end delimiter");

  static bm_blk_t data[4096];
  int ndata = 0;
  while (remaining > 0) {
    int k = remaining >= 31 ? 27 : (int)remaining - 4;
    bm_blk_t cw[27], par[4];
    for (int i = 0; i < k; i++) cw[i] = read_block(b->line, pos + 66 * i);
    for (int q = 0; q < 4; q++) par[q] = read_block(b->line, pos + 66 * (k + q));
    if (flip && ndata == 0) cw[0].pl ^= 0xF0ull;
    int corrected = bm_cw_decode(cw, k, par);
    CHECK(corrected >= 0 && (!flip || ndata || corrected == 2), "upstream codeword decode %d", corrected);
    memcpy(data + ndata, cw, sizeof(bm_blk_t) * (size_t)k);
    ndata += k;
    pos += 66 * (k + 4);
    remaining -= k + 4;
  }
  CHECK(ndata == b->data_blocks, "burst carries %d data blocks, built %d", ndata, b->data_blocks);

  uint64_t scrambler = (1ull << 58) - 1;
  uint8_t bytes[2200];
  int nbytes = 0, in_frame = 0, frames = 0;
  *nmpcp = 0;
  for (int i = 0; i < ndata; i++) {
    uint8_t kind[8], byte[8];
    data[i].pl = bm_descramble(&scrambler, data[i].pl);
    CHECK(bm_decode_block(data[i], kind, byte), "upstream block %d invalid", i);
    for (int c = 0; c < 8; c++) {
      if (kind[c] == BM_CH_START) {
        in_frame = 1;
        nbytes = 0;
      } else if (kind[c] == BM_CH_DATA && in_frame) {
        bytes[nbytes++] = byte[c];
      } else if (kind[c] == BM_CH_TERM && in_frame) {
        in_frame = 0;
        uint16_t llid = (uint16_t)(bytes[4] << 8 | bytes[5]);
        CHECK(llid == b->llid && bm_crc8(bytes + 1, 5) == bytes[6], "upstream preamble");
        int len = nbytes - 7 - 4;
        const uint8_t *f = bytes + 7;
        uint32_t fcs = bm_crc32(f, (size_t)len);
        CHECK(memcmp(&fcs, f + len, 4) == 0, "upstream FCS");
        if (f[12] == 0x88 && f[13] == 0x08) {
          uint32_t ts = (uint32_t)f[16] << 24 | (uint32_t)f[17] << 16 | (uint32_t)f[18] << 8 | f[19];
          CHECK(ts == b->ts, "MPCP timestamp");
          if (f[15] == 3) *report = (uint32_t)f[22] << 24 | (uint32_t)f[23] << 16 | (uint32_t)f[24] << 8 | f[25];
          (*nmpcp)++;
        } else {
          frame_ids[frames] = f[14] << 24 | f[15] << 16 | f[16] << 8 | f[17];
          CHECK(len == bm_frame_len(frame_ids[frames]), "upstream frame length");
          frames++;
        }
      }
    }
  }
  return frames;
}

static void gate_frame(uint8_t *f, uint32_t ts, int disc, uint32_t start, int len, int sync) {
  uint8_t fields[16];
  int n = 0;
  fields[n++] = (uint8_t)(1 | disc << 3);
  for (int i = 0; i < 4; i++) fields[n++] = (uint8_t)(start >> (8 * (3 - i)));
  fields[n++] = (uint8_t)(len >> 8);
  fields[n++] = (uint8_t)len;
  if (disc) {
    fields[n++] = (uint8_t)(sync >> 8);
    fields[n++] = (uint8_t)sync;
  }
  bm_mpcp_build(f, 0x02BA00000001ull, BM_OPC_GATE, ts, fields, n);
}

static void test_onu(void) {
  bm_onu_reset(5);
  bm_onu_cfg_t cfg = {32, 32, 50, 100000, 1000, 8, (1ull << 58) - 1, 0, 0};
  int onu = bm_onu_add(0x020000000100ull, 1, &cfg);
  uint8_t f[60];

  /* Discovery */
  gate_frame(f, 1000, 1, 2000, 200, 50);
  bm_onu_rx(onu, 165000, BM_LLID_BCAST, f);
  int64_t due = bm_onu_due(onu), start;
  CHECK(due >= 165000 + 1000 * 165 && due <= 165000 + 1111 * 165, "discovery start %lld", (long long)due);
  int id = bm_onu_fire(onu, due - 10, &start);
  CHECK(id >= 0 && bm_burst(id)->disc && bm_burst(id)->llid == BM_LLID_BCAST, "discovery burst");
  int frames[64], nmpcp = 0;
  uint32_t report = 0;
  if (id >= 0) CHECK(parse_burst(bm_burst(id), frames, &nmpcp, &report, 0) == 0 && nmpcp == 1, "REGISTER_REQ burst");
  CHECK((bm_burst(id)->ts - 1000) * 165 == (uint32_t)(start + bm_burst(id)->bd_offset - 165000),
        "timestamp is the clock at the delimiter");

  /* REGISTER, then the ACK grant */
  uint8_t fields[16] = {0, 7, 0x01, 0, 50, 8, 0, 32, 0, 32};
  bm_mpcp_build(f, 0x02BA00000001ull, BM_OPC_REGISTER, 5000, fields, 10);
  memcpy(f, "\x02\x00\x00\x00\x01\x00", 6);
  bm_onu_rx(onu, 2000000, BM_LLID_BCAST, f);
  CHECK(bm_onu_link_state(onu, 0) == BM_LINK_REGISTERING && bm_onu_link_llid(onu, 0) == 7, "REGISTERING");
  fields[0] = 1;
  gate_frame(f, 5100, 0, 6000, 100, 0);
  bm_onu_rx(onu, 2000000 + 100 * 165, 7, f);
  id = bm_onu_fire(onu, bm_onu_due(onu) - 1, &start);
  CHECK(id >= 0 && bm_onu_link_state(onu, 0) == BM_LINK_REGISTERED, "REGISTER_ACK sent");
  if (id >= 0) parse_burst(bm_burst(id), frames, &nmpcp, &report, 0);
  CHECK(nmpcp == 2, "ACK burst carries ACK and REPORT (%d)", nmpcp);

  /* Client frames in a grant sized from the REPORT */
  uint64_t rng = 3;
  int ids[20];
  uint32_t bytes = 0;
  for (int i = 0; i < 20; i++) {
    ids[i] = bm_frame_new((int)bm_rand_range(&rng, 60, 1996), bm_rand(&rng));
    bm_onu_enqueue(onu, 0, ids[i]);
    bytes += (uint32_t)bm_frame_len(ids[i]) + 24;
  }
  int grant = bm_grant_tq(bm_report_blocks(bytes), 32, 50);
  gate_frame(f, 9000, 0, 10000, grant, 0);
  bm_onu_rx(onu, 3000000, 7, f);
  id = bm_onu_fire(onu, bm_onu_due(onu) - 1, &start);
  CHECK(id >= 0 && bm_burst(id)->nframes == 20, "all 20 frames fit a grant from their REPORT");
  if (id >= 0) {
    int n = parse_burst(bm_burst(id), frames, &nmpcp, &report, 1);
    int same = n == 20;
    for (int i = 0; i < n && same; i++) same = frames[i] == ids[i];
    CHECK(same && report == 0, "burst frames in order, REPORT %u", report);
    CHECK(bm_burst(id)->bits <= (int64_t)grant * 165, "burst longer than its grant");
  }

  /* One byte short of the grant leaves the last frame queued */
  for (int i = 0; i < 3; i++) bm_onu_enqueue(onu, 0, ids[i]);
  bytes = 3 * 24 + (uint32_t)(bm_frame_len(ids[0]) + bm_frame_len(ids[1]) + bm_frame_len(ids[2]));
  int blocks_needed = bm_report_blocks(bytes);
  int short_grant = bm_grant_tq(blocks_needed, 32, 50) - 1;
  gate_frame(f, 12000, 0, 14000, short_grant, 0);
  bm_onu_rx(onu, 4000000, 7, f);
  id = bm_onu_fire(onu, bm_onu_due(onu) - 1, &start);
  CHECK(id >= 0 && bm_burst(id)->nframes <= 3, "short grant");

  /* MPCP timeout */
  due = bm_onu_due(onu);
  bm_onu_fire(onu, due, &start);
  CHECK(bm_onu_link_state(onu, 0) == BM_LINK_UNREG && bm_onu_count(onu, BM_ONU_CNT_TIMEOUT) == 1, "ONU timeout");
}

/* 1.25 GB/S BURSTS AGAINST AN INDEPENDENT PARSER */

typedef struct {
  int groups;
  int invalid;      /* code violations and disparity errors */
  int violations;
  int disparity_errors;
  int first_invalid;
  int frames;
  int fec_frames;
  int bad;          /* frames whose layout, CRC-8, FCS or parity is wrong */
  int min_gap;      /* code-groups from a last FCS or parity byte to the next start */
  int ids[256];     /* client frame ids, from the FEC-protected bytes 14 to 17 */
  uint32_t ts[4];   /* timestamps of the MPCP frames */
  int ts_pos[4];
  uint32_t report;
  int nmpcp;
} parse1g_t;

/* Code-groups of a frame with the shortest gap, written from the format tables */
static int groups_1g(int len, int fec) {
  int odd = len % 2;
  if (!fec) return 8 + len + 1 + 1 + odd + 10;
  int m = len + 7;
  int n = (m + 238) / 239;
  return 1 + m + 2 + 16 * n + 1 + 1 + odd + 10;
}

static int group_at(const uint8_t *line, int pos) {
  int group = 0;
  for (int i = 0; i < 10; i++) group |= get_bit(line, (int64_t)pos * 10 + i) << i;
  return group;
}

static void parse_1g(const bm_burst_t *b, int laser_on, int sync_time, parse1g_t *p) {
  memset(p, 0, sizeof *p);
  p->first_invalid = -1;
  p->min_gap = 1 << 30;
  int groups = (int)(b->ui / 10);
  p->groups = groups;
  int *value = (int *)calloc((size_t)groups, sizeof(int));
  int *special = (int *)calloc((size_t)groups, sizeof(int));
  int rd = -1;
  for (int pos = 2 * laser_on; pos < groups; pos++) {
    int control, violation, disparity;
    value[pos] = bm_8b10b_decode(group_at(b->line, pos), &rd, &control, &violation, &disparity);
    special[pos] = control;
    if (violation || disparity) {
      p->invalid++;
      p->violations += violation;
      p->disparity_errors += disparity;
      if (p->first_invalid < 0) p->first_invalid = pos;
    }
  }
  /* Sync time: /I/ only, then the first start */
  int pos = 2 * laser_on;
  for (; pos < 2 * (laser_on + sync_time); pos += 2)
    if (!(special[pos] && value[pos] == 0xBC && !special[pos + 1] &&
          (value[pos + 1] == 0xC5 || value[pos + 1] == 0x50)))
      p->bad++;
  int last_end = -1;
  while (pos < groups) {
    if (special[pos] && value[pos] == 0xBC) {
      pos += 2;
      continue;
    }
    int fec = special[pos] && value[pos] == 0x5C;
    if (!fec && !(special[pos] && value[pos] == 0xFB)) {
      p->bad++;
      break;
    }
    if (pos % 2) p->bad++;
    if (last_end >= 0 && pos - last_end - 1 < p->min_gap) p->min_gap = pos - last_end - 1;
    int start = pos++;
    uint8_t bytes[2100];
    int m = 0;
    while (pos + 1 < groups && !(special[pos] && value[pos] == 0xFD) && m < 2100) bytes[m++] = (uint8_t)value[pos++];
    int len = m - 7;
    if (len < 64 || !special[pos + 1] || value[pos + 1] != 0xF7) {
      p->bad++;
      break;
    }
    pos += 2;
    int ok = bytes[0] == 0x55 && bytes[1] == 0xD5 && bytes[2] == 0x55 && bytes[3] == 0x55 &&
             bm_crc8(bytes + 1, 5) == bytes[6];
    uint32_t fcs = bm_crc32(bytes + 7, (size_t)len - 4);
    ok &= memcmp(&fcs, bytes + 7 + len - 4, 4) == 0;
    if (fec) {
      for (int j = 0; 239 * j < m; j++) {
        int k = m - 239 * j < 239 ? m - 239 * j : 239;
        uint8_t parity[BM_RS1G_PAR], block[BM_RS_N];
        bm_rs1g_encode(bytes + 239 * j, k, parity);
        memcpy(block, bytes + 239 * j, (size_t)k);
        for (int q = 0; q < 16; q++) {
          ok &= !special[pos] && value[pos] == parity[q];
          block[k + q] = (uint8_t)value[pos++];
        }
        ok &= bm_rs1g_decode(block, k) == 0;
      }
      last_end = pos - 1;
      ok &= special[pos] && value[pos] == 0xFD && special[pos + 1] && value[pos + 1] == 0xF7;
      pos += 2;
      p->fec_frames++;
    } else {
      last_end = pos - 3;
    }
    if (len % 2) {
      ok &= special[pos] && value[pos] == 0xF7;
      pos++;
    }
    ok &= pos % 2 == 0;
    if (!ok) p->bad++;
    /* A frame's own line bytes end after its five /I/ */
    if (pos + 10 - start != groups_1g(len, fec)) p->bad++;
    const uint8_t *data = bytes + 7;
    if (data[12] == 0x88 && data[13] == 0x08 && p->nmpcp < 4) {
      p->ts_pos[p->nmpcp] = start;
      p->ts[p->nmpcp] = (uint32_t)data[16] << 24 | (uint32_t)data[17] << 16 | (uint32_t)data[18] << 8 | data[19];
      if (data[15] == BM_OPC_REPORT)
        p->report = (uint32_t)data[22] << 24 | (uint32_t)data[23] << 16 | (uint32_t)data[24] << 8 | data[25];
      p->nmpcp++;
    } else if (p->frames - p->nmpcp < 256) {
      p->ids[p->frames - p->nmpcp] =
          (int)((uint32_t)data[14] << 24 | (uint32_t)data[15] << 16 | (uint32_t)data[16] << 8 | data[17]);
    }
    p->frames++;
  }
  free(value);
  free(special);
}

static void test_onu_1g(void) {
  bm_onu_reset(9);
  bm_onu_cfg_t cfg = {32, 32, 54, 100000, 1000, 8, 0, 1, 1};
  bm_onu_cfg_t cfg_10g = {32, 32, 50, 100000, 1000, 8, 1, 0, 0};
  int onu = bm_onu_add(0x020000000200ull, 1, &cfg);
  int other = bm_onu_add(0x020000000300ull, 1, &cfg_10g);
  uint8_t f[60];

  /* Each ONU answers only discovery GATEs of its own rate */
  gate_frame(f, 1000, 1, 2000, 200, 54);
  bm_onu_rx(onu, 165000, BM_LLID_BCAST, f);
  CHECK(bm_onu_due(onu) == INT64_MAX, "1G ONU answers a 10G discovery GATE");
  f[20] |= 0x10;
  uint32_t fcs = bm_crc32(f, 56);
  memcpy(f + 56, &fcs, 4);
  bm_onu_rx(other, 165000, BM_LLID_BCAST, f);
  CHECK(bm_onu_due(other) == INT64_MAX, "10G ONU answers a 1G discovery GATE");
  bm_onu_rx(onu, 165000, BM_LLID_BCAST, f);
  int64_t start;
  int id = bm_onu_fire(onu, bm_onu_due(onu) - 10, &start);
  CHECK(id >= 0 && bm_burst(id)->rate_1g && bm_burst(id)->disc, "1G discovery burst");
  parse1g_t p;
  if (id >= 0) {
    const bm_burst_t *b = bm_burst(id);
    parse_1g(b, 32, 54, &p);
    CHECK(p.invalid == 0 && p.bad == 0 && p.frames == 1 && p.fec_frames == 1 && p.nmpcp == 1,
          "REGISTER_REQ burst: %d invalid, %d bad, %d frames, %d FEC", p.invalid, p.bad, p.frames, p.fec_frames);
    CHECK(p.groups == 2 * (32 + 54) + 102, "discovery burst of %d code-groups", p.groups);
    CHECK(p.ts[0] == b->grant_start + 32 + 54, "REGISTER_REQ timestamp %u", p.ts[0]);
    CHECK(b->bits * 4 >= b->ui * 33 && b->bits <= (int64_t)b->grant_tq * 165, "discovery burst length");
  }

  /* REGISTER with the FEC request, then the ACK grant */
  uint8_t fields[16] = {0, 9, 0x01, 0, 54, 8, 0, 32, 0, 32, 0x01};
  bm_mpcp_build(f, 0x02BA00000001ull, BM_OPC_REGISTER, 5000, fields, 11);
  memcpy(f, "\x02\x00\x00\x00\x02\x00", 6);
  bm_onu_rx(onu, 2000000, BM_LLID_BCAST, f);
  CHECK(bm_onu_link_state(onu, 0) == BM_LINK_REGISTERING && bm_onu_link_fec(onu, 0), "REGISTERING with FEC");
  gate_frame(f, 5100, 0, 6000, 32 + 54 + 102, 0);
  bm_onu_rx(onu, 2000000 + 100 * 165, 9, f);
  id = bm_onu_fire(onu, bm_onu_due(onu) - 1, &start);
  CHECK(id >= 0 && bm_onu_link_state(onu, 0) == BM_LINK_REGISTERED, "1G REGISTER_ACK sent in a grant of 188 TQ");
  if (id >= 0) {
    parse_1g(bm_burst(id), 32, 54, &p);
    CHECK(p.invalid == 0 && p.bad == 0 && p.nmpcp == 2 && p.fec_frames == 2, "ACK burst: %d MPCP frames", p.nmpcp);
    CHECK(p.ts[1] == p.ts[0] + 51 && p.ts[0] == 6000 + 32 + 54, "ACK and REPORT timestamps at their own starts");
  }

  /* Client frames in a grant sized from the REPORT's line bytes */
  uint64_t rng = 11;
  int ids[20];
  uint32_t bytes = 0;
  for (int i = 0; i < 20; i++) {
    ids[i] = bm_frame_new((int)bm_rand_range(&rng, 60, 1996), bm_rand(&rng));
    bm_onu_enqueue(onu, 0, ids[i]);
    bytes += (uint32_t)groups_1g(bm_frame_len(ids[i]) + 4, 1);
  }
  int grant = 32 + 54 + (int)(bytes + 102 + 1) / 2;
  gate_frame(f, 9000, 0, 10000, grant, 0);
  bm_onu_rx(onu, 3000000, 9, f);
  id = bm_onu_fire(onu, bm_onu_due(onu) - 1, &start);
  CHECK(id >= 0 && bm_burst(id)->nframes == 20, "all 20 frames fit a grant from their line bytes");
  if (id >= 0) {
    const bm_burst_t *b = bm_burst(id);
    parse_1g(b, 32, 54, &p);
    int same = p.frames == 21;
    for (int i = 0; i < 20 && same; i++) {
      const uint8_t *data = bm_frame_data(ids[i]);
      same = p.ids[i] == (int)((uint32_t)data[14] << 24 | (uint32_t)data[15] << 16 | (uint32_t)data[16] << 8 | data[17]);
    }
    CHECK(same && p.invalid == 0 && p.bad == 0 && p.report == 0, "1G burst: %d frames, %d invalid, %d bad, REPORT %u",
          p.frames, p.invalid, p.bad, p.report);
    CHECK(p.min_gap >= 12, "gap of %d code-groups", p.min_gap);
    CHECK(b->ui <= (int64_t)grant * 20, "1G burst longer than its grant");

    /* A code violation and a disparity error, each alone on the line */
    int pos = b->frame_start[3] + 20;
    bm_burst1g_fault(id, pos, BM_G1_VIOLATION, 0);
    parse_1g(b, 32, 54, &p);
    CHECK(p.invalid == 1 && p.violations == 1 && p.first_invalid == pos, "one code violation at %d: %d invalid at %d",
          pos, p.invalid, p.first_invalid);
    int placed = 0;
    for (int at = b->frame_start[5] + 30; at < b->frame_start[5] + 60 && !placed; at++)
      placed = bm_burst1g_fault(id, at, BM_G1_DISPARITY, 0);
    parse_1g(b, 32, 54, &p);
    CHECK(placed && p.invalid == 2 && p.disparity_errors == 1, "one disparity error: %d invalid, %d disparity",
          p.invalid, p.disparity_errors);

    /* The 1G word samples each UI once, whatever the sub-UI offset */
    bm_us_reset();
    bm_us_place(id, 1000003);
    int64_t first = bm_us1g_slot(id, 0);
    int match = 1;
    for (int64_t u = 0; u < 4000 && match; u++) {
      int64_t slot = first + u;
      uint16_t word;
      int sd;
      bm_us1g_word(slot / 16, &word, &sd);
      match = sd && ((word >> (slot % 16)) & 1) == get_bit(b->line, u);
    }
    CHECK(match && bm_us1g_slot(id, 1) == first + 1, "1G word sampling");
  }

  /* REPORT counts the line bytes of what is left */
  for (int i = 0; i < 3; i++) bm_onu_enqueue(onu, 0, ids[i]);
  gate_frame(f, 12000, 0, 14000, 32 + 54 + 51, 0);
  bm_onu_rx(onu, 4000000, 9, f);
  id = bm_onu_fire(onu, bm_onu_due(onu) - 1, &start);
  if (id >= 0) parse_1g(bm_burst(id), 32, 54, &p);
  uint32_t left = 0;
  for (int i = 0; i < 3; i++) left += (uint32_t)groups_1g(bm_frame_len(ids[i]) + 4, 1);
  CHECK(id >= 0 && bm_burst(id)->nframes == 0 && p.report == left, "REPORT-only burst reports %u, expected %u",
        p.report, left);
}

/* Runs every check on the committed cases and, when given, on generated ones */
int bm_selftest(const char *cases_dir, const char *generated_dir) {
  failures = checks = 0;
  bm_rs_init();
  test_crc(cases_dir);
  test_mpcp(cases_dir);
  test_rs(cases_dir);
  if (generated_dir && generated_dir[0]) test_rs(generated_dir);
  test_rs1g(cases_dir);
  if (generated_dir && generated_dir[0]) test_rs1g(generated_dir);
  test_8b10b();
  test_scrambler();
  test_blocks();
  test_arithmetic();
  test_ds_receiver();
  test_onu();
  test_onu_1g();
  printf("model self-test: %d checks passed, %d failed\n", checks - failures, failures);
  return failures;
}
