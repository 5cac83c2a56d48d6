#ifndef BAT_LINE_H
#define BAT_LINE_H

#include <stddef.h>

#include "bat_model.h"

#ifdef __cplusplus
extern "C" {
#endif

void bm_bits_put(uint8_t *buf, int64_t pos, uint64_t value, int count);
bm_burst_t *bm_burst_mut(int id);
void bm_burst_release(int id);

/* 1.25 Gb/s burst building: begin, add frames in line order, render */
void bm_burst1g_begin(bm_burst_t *b, int laser_on, int sync_time);
int bm_burst1g_add(bm_burst_t *b, uint16_t llid, const uint8_t *data, int len, int fec);
void bm_burst1g_render(bm_burst_t *b);
void bm_burst1g_release(bm_burst_t *b);

#ifdef __cplusplus
}
#endif

#endif
