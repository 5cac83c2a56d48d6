#ifndef BAT_MODEL_H
#define BAT_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* LINE CONSTANTS */
#define BM_CW_DATA 27
#define BM_CW_PAR 4
#define BM_RS_N 255
#define BM_RS_K 223
#define BM_RS_PAR 32
#define BM_RS1G_K 239
#define BM_RS1G_PAR 16
#define BM_BITS_PER_TQ 165
#define BM_BITS_PER_CYCLE 132
#define BM_LDS_TQ 8
#define BM_LLID_BCAST 0x7FFF
#define BM_FRAME_MAX 2000
#define BM_REPORT_FOOTPRINT 84
/* Two ONUs past the block's 128, so that a registration of each rate can meet a full free list */
#define BM_MAX_ONUS 130
#define BM_MAX_LINKS 2
#define BM_ONU_LOOKAHEAD (4 * BM_BITS_PER_CYCLE)
#define BM_UI_PER_TQ 20
#define BM_UI_PER_CYCLE 16
#define BM_QUARTERS_PER_UI 33 /* a line bit is 4 quarters, a UI 8.25 line bits */
#define BM_R1 84              /* line bytes of a 64-byte MPCP frame at 1.25 Gb/s */
#define BM_R1_FEC 102
#define BM_FRAMES_10G 64
#define BM_FRAMES_1G 2100 /* a 2 ms grant of minimum frames */

#define BM_OPC_GATE 0x0002
#define BM_OPC_REPORT 0x0003
#define BM_OPC_REG_REQ 0x0004
#define BM_OPC_REGISTER 0x0005
#define BM_OPC_REG_ACK 0x0006

/* A 66-bit block: sync header in bits [1:0], payload in bits [65:2] */
typedef struct {
  uint8_t sh;
  uint64_t pl;
} bm_blk_t;

/* CHECKSUMS */
uint8_t bm_crc8(const uint8_t *data, size_t len);
uint32_t bm_crc32(const uint8_t *data, size_t len);
uint8_t bm_preamble_crc8(uint16_t llid);

/* SCRAMBLER x^58+x^39+1, state bit 0 is the newest output bit */
uint64_t bm_scramble(uint64_t *state, uint64_t payload);
uint64_t bm_descramble(uint64_t *state, uint64_t payload);

/* RS(255,223) */
void bm_rs_init(void);
void bm_rs_encode(const uint8_t msg[BM_RS_K], uint8_t parity[BM_RS_PAR]);
/* Corrects cw in place; first is the first transmitted symbol index. Returns
   the number of symbols corrected, or -1 when the word is uncorrectable. */
int bm_rs_decode(uint8_t cw[BM_RS_N], int first);
/* Codeword mapping of k data blocks (1..27) and its four parity blocks */
int bm_cw_pack(const bm_blk_t *blocks, int k, uint8_t msg[BM_RS_K]);
void bm_cw_unpack(const uint8_t msg[BM_RS_K], int k, bm_blk_t *blocks);
void bm_cw_parity_blocks(const uint8_t parity[BM_RS_PAR], bm_blk_t par[BM_CW_PAR]);
void bm_cw_parity_symbols(const bm_blk_t par[BM_CW_PAR], uint8_t parity[BM_RS_PAR]);
/* Encodes k blocks and returns their parity blocks */
void bm_cw_encode(const bm_blk_t *blocks, int k, bm_blk_t par[BM_CW_PAR]);
/* Corrects k data blocks from their parity blocks; same return as bm_rs_decode */
int bm_cw_decode(bm_blk_t *blocks, int k, const bm_blk_t par[BM_CW_PAR]);

/* RS(255,239) over the same field and roots. A block is length data bytes
   (1 to 239), first sent first, then its 16 parity bytes. */
void bm_rs1g_encode(const uint8_t *data, int length, uint8_t parity[BM_RS1G_PAR]);
/* Corrects the block in place; same return as bm_rs_decode */
int bm_rs1g_decode(uint8_t *block, int length);

/* 64B/66B */
enum { BM_CH_DATA = 0, BM_CH_IDLE, BM_CH_START, BM_CH_TERM, BM_CH_ERROR };
/* Eight characters (kind, byte) to one block; returns 0 when not encodable */
int bm_encode_block(const uint8_t kind[8], const uint8_t byte[8], bm_blk_t *blk);
/* One block to eight characters; returns 0 for an invalid block */
int bm_decode_block(bm_blk_t blk, uint8_t kind[8], uint8_t byte[8]);

/* ARITHMETIC */
int bm_fec_overhead(int phase, int blocks);
double bm_ds_bound_bytes_per_cycle(void);
double bm_ds_bound_cycles(int64_t frame_bytes, int64_t frames);
int bm_grant_blocks(int data_blocks);
int bm_grant_tq(int data_blocks, int laser_on, int sync_time);
int bm_report_blocks(uint32_t queued_bytes);
int bm_max_data_blocks(int grant_tq, int laser_on, int sync_time);

/* Phase and deficit mirror of MAC Control */
typedef struct {
  int phase;
  int deficit;
} bm_mirror_t;
void bm_mirror_block(bm_mirror_t *m, int all_idle);

/* RANDOM */
uint64_t bm_rand(uint64_t *state);
uint32_t bm_rand_range(uint64_t *state, uint32_t lo, uint32_t hi);

/* FRAME STORE: client frames from DA to payload, FCS not included */
int bm_frame_new(int len, uint64_t seed);
int bm_frame_from_bytes(const uint8_t *data, int len);
int bm_frame_len(int id);
const uint8_t *bm_frame_data(int id);
int bm_frame_load_hex(const char *path, int *ids, int max);
void bm_frame_store_reset(void);

/* DOWNSTREAM RECEIVER */
typedef struct {
  int64_t s_bit;     /* line bit of the /S/ block's first bit */
  int64_t end_block; /* line block of the terminating character */
  int s_lane;        /* 0 or 4 */
  int s_slot;        /* 0 or 1 */
  int s_pos;         /* codeword data position of the /S/ block */
  int end_pos;       /* data position of the block with the last FCS byte */
  int end_byte;      /* byte of that block, 0..7 */
  int preamble_ok;
  int crc8_ok;
  int fcs_ok;
  int error;         /* ended by /E/ or a coding error */
  uint16_t llid;
  int len;           /* DA to pad, FCS removed */
  uint8_t data[2100];
} bm_ds_frame_t;

typedef struct {
  int64_t blocks;
  int64_t codewords;
  int64_t cw_corrected;
  int64_t cw_failed;
  int64_t sync_losses;
  int64_t code_errors;
  int64_t frames;
  int64_t bad_frames;
  int64_t idle_blocks;
  int64_t data_blocks;
  int locked;
} bm_ds_stats_t;

void bm_ds_reset(void);
void bm_ds_push(int64_t cycle, const uint64_t word[3]);
int bm_ds_pop(bm_ds_frame_t *out);
const bm_ds_stats_t *bm_ds_stats(void);

/* MPCP FRAMES */
int bm_mpcp_build(uint8_t out[60], uint64_t sa, uint16_t opcode, uint32_t ts,
                  const uint8_t *fields, int nfields);

/* ONU MODEL */
typedef struct {
  int laser_on;
  int laser_off;
  int sync_time;
  uint32_t timeout;      /* TQ */
  int disc_permille;     /* chance to answer a discovery GATE */
  int pending_max;       /* grants the ONU queues */
  uint64_t seed;         /* upstream scrambler seed */
  int rate_1g;           /* sends at 1.25 Gb/s and answers only 1G discovery */
  int fec_capable;       /* a 1G ONU's REGISTER_REQ goes out as an FEC frame */
} bm_onu_cfg_t;

enum { BM_LINK_UNREG = 0, BM_LINK_REGISTERING = 1, BM_LINK_REGISTERED = 2 };

void bm_onu_reset(uint64_t seed);
int bm_onu_add(uint64_t mac0, int links, const bm_onu_cfg_t *cfg);
void bm_onu_set_cfg(int onu, const bm_onu_cfg_t *cfg);
/* Delivers a downstream MPCP frame (60 bytes) at ONU line bit t */
void bm_onu_rx(int onu, int64_t t, uint16_t llid, const uint8_t frame[60]);
/* ONU line bit of the next event, INT64_MAX when none */
int64_t bm_onu_due(int onu);
/* Runs the ONU up to t; returns a burst id (or -1) and its start bit */
int bm_onu_fire(int onu, int64_t t, int64_t *start);
int bm_onu_enqueue(int onu, int link, int frame_id);
int bm_onu_link_state(int onu, int link);
int bm_onu_link_llid(int onu, int link);
uint64_t bm_onu_link_mac(int onu, int link);
int bm_onu_link_queue(int onu, int link);
int bm_onu_clock(int onu, int64_t t, uint32_t *tq, int *bits);
int bm_onu_count(int onu, int what);
void bm_onu_deregister_request(int onu, int link);
/* The next count client frames of a link carry another link's LLID */
void bm_onu_wrong_llid(int onu, int link, int count);
/* Unicast bursts are sized as if every grant were tq longer */
void bm_onu_overrun(int onu, int tq);
/* Bursts are built that many line bits ahead of their start, so that the
   testbench can move them earlier on the line */
void bm_onu_fire_early(int onu, int64_t bits);
/* A 1G ONU sends the REPORT of a unicast burst after its client frames */
void bm_onu_report_last(int onu, int on);
int bm_report_burst_tq(int onu);
int bm_onu_rate_1g(int onu);
int bm_onu_link_fec(int onu, int link);

enum {
  BM_ONU_CNT_DISC_SENT = 0,
  BM_ONU_CNT_REG_RX,
  BM_ONU_CNT_DENY_RX,
  BM_ONU_CNT_DEREG_RX,
  BM_ONU_CNT_ACK_SENT,
  BM_ONU_CNT_REPORT_SENT,
  BM_ONU_CNT_GRANT_DROP,
  BM_ONU_CNT_GRANT_LATE,
  BM_ONU_CNT_TIMEOUT,
  BM_ONU_CNT_GATE_RX,
  BM_ONU_CNT_BAD_GATE,
  BM_ONU_CNT_N
};

/* Bursts built by the ONUs */
typedef struct {
  int onu;
  int link;
  int disc;
  uint16_t llid;          /* preamble LLID */
  uint32_t ts;            /* timestamp at the delimiter */
  int64_t onu_start;      /* ONU line bit of laser on */
  int64_t bd_offset;      /* bits from laser on to the delimiter */
  int64_t bits;           /* laser on to the end of the end delimiter */
  int data_blocks;
  int nframes;
  int *frame_ids;         /* client frames carried, in order */
  uint8_t *frame_wrong_llid; /* sent with another LLID in its preamble */
  int frame_cap;
  int mpcp_kind[4];       /* MPCP frames carried, first is first */
  int nmpcp;
  int64_t report_bytes;   /* queued bytes in its REPORT, -1 without one */
  int grant_tq;
  uint32_t grant_start;
  uint8_t *line;          /* packed line bits, bit 0 first */
  int64_t olt_start;      /* set when placed */
  int placed;
  /* 1.25 Gb/s: line holds UI, bits and bd_offset stay in 10G line bits */
  int rate_1g;
  int fec;                /* client frames and REPORT sent as FEC frames */
  int64_t ui;             /* laser on to laser off */
  int line_bytes;         /* code-groups from the first start to the end */
  int nframes_1g;         /* MPCP frames first, then client frames */
  int *frame_start;       /* code-group of each start from laser on */
  int *frame_len;         /* DA to FCS */
  uint8_t *frame_fec;
  uint32_t frame_ts[4];   /* timestamps of the MPCP frames */
  void *frames_1g;        /* bytes and faults, for rebuilding the line */
  bm_blk_t *plain_10g;    /* 10G data blocks before scrambling */
  uint64_t seed_10g;
} bm_burst_t;

const bm_burst_t *bm_burst(int id);
void bm_burst_corrupt(int id, int64_t bit);
/* Before it is placed, the burst loses its end delimiter */
void bm_burst_drop_ebd(int id);
/* Before it is placed, data block index of a 10G burst is replaced and the
   line built again, FEC parity and scrambler over the new block. Bits flipped
   before are lost, and a dropped end delimiter stays dropped. Returns 0 when
   it holds nothing. */
int bm_burst_block_set(int id, int index, int sh, uint64_t pl);
/* Data block index of a 10G burst before scrambling; 0 when there is none */
int bm_burst_block(int id, int index, bm_blk_t *blk);

/* 1.25 GB/S BURSTS */
/* Code-groups of a frame of len bytes with FCS, with the shortest gap */
int bm_line1g_groups(int len, int fec);
/* Code-group faults, applied as the line is rebuilt. An invalid code-group
   leaves the running disparity where the receiver's rule puts it, so the
   code-groups after it are sent in the receiver's column. */
enum {
  BM_G1_NONE = 0,
  BM_G1_VIOLATION, /* a code-group in neither column */
  BM_G1_DISPARITY, /* the right code-group from the other column */
  BM_G1_SPECIAL,   /* value is sent as that special code-group */
  BM_G1_BYTE,      /* value replaces the byte; FEC parity is computed over it */
  BM_G1_LINE       /* value is sent as a data code-group, after FEC parity */
};
/* pos counts code-groups from laser on; returns 0 when it holds nothing */
int bm_burst1g_fault(int id, int pos, int kind, int value);
/* Code-group at pos from laser on: [7:0] value, [8] special, -1 past the end */
int bm_burst1g_symbol(int id, int pos);
/* Flips each UI with probability ratio from position from on, from the
   model's own generator; returns the number flipped */
int bm_burst1g_bit_errors(int id, int from, double ratio, uint64_t seed);

/* UPSTREAM LINE */
void bm_us_reset(void);
/* Places a burst at OLT line bit t; returns the number of bursts it overlaps */
int bm_us_place(int id, int64_t t);
void bm_us_word(int64_t cycle, uint64_t word[3], int *sd);
/* 16 UI of the 1.25 Gb/s output, bit 0 first. Every burst is seen at both
   rates, sampled at the middle of each UI or line bit. */
void bm_us1g_word(int64_t cycle, uint16_t *word, int *sd);
/* First UI slot, counted from cycle 0, whose sample holds UI n of a placed
   1G burst */
int64_t bm_us1g_slot(int id, int64_t n);
void bm_us_retire(int64_t cycle);

#ifdef __cplusplus
}
#endif

#endif
