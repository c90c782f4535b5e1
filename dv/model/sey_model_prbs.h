#ifndef SEY_MODEL_PRBS_H
#define SEY_MODEL_PRBS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* PRBS-31 checkers, called by the reference model */
void sm_prbs_init(void);
void sm_prbs_core_reset(void);
void sm_prbs_push(int link, uint32_t pair, int st0, int st1, int64_t t_pin_ps);
void sm_prbs_reg_write(int addr, uint32_t value, int64_t w_lo, int64_t w_hi);
void sm_prbs_crossing(int64_t w, int64_t t_ps, int in_reset);

/* the 32 bits of a pair as predicted from the pair before it and its own earlier bits */
uint32_t sm_prbs_predict(uint32_t previous, uint32_t pair);

/* values the design shows, as they stood after crossing w; -1 when w is not kept */
enum { SM_PRBS_STATUS = 0, SM_PRBS_ALARM, SM_PRBS_COUNTER };
int64_t sm_prbs_value(int what, int index, int64_t w);
/* 1 when value equals the one after some crossing from w_lo to w_hi */
int sm_prbs_read_ok(int what, int index, uint32_t value, int64_t w_lo, int64_t w_hi);
/* pairs whose second word is sampled from this time on are read in the crossing at t_row_ps or later */
int64_t sm_prbs_pin_boundary(int link, int64_t t_row_ps);
uint32_t sm_prbs_enabled(void);
int64_t sm_prbs_stat(int link, int which);

enum {
  SM_PRBS_STAT_PAIRS = 0,
  SM_PRBS_STAT_ERRORED,
  SM_PRBS_STAT_COUNTED,
  SM_PRBS_STAT_LOSSES,
  SM_PRBS_STAT_LOCKS,
  SM_PRBS_STAT_MISSING,
  SM_PRBS_STAT_COUNT
};

#ifdef __cplusplus
}
#endif

#endif
