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

#ifdef __cplusplus
}
#endif

#endif
