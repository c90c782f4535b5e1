#ifndef SEY_MODEL_PATTERN_H
#define SEY_MODEL_PATTERN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* pattern playback, called by the reference model */
void smp_init(void);
void smp_core_reset(void);
void smp_reg_write(int addr, uint32_t value, int64_t w_lo, int64_t w_hi);
void smp_crossing(int64_t w, int serve, int byte, int in_reset);
int smp_frame_owned(int64_t w);
int smp_frame(int64_t w, const uint32_t *frame);
int smp_fragment_open(const int64_t *rows, int nrows);
int smp_fragment_try(int c);
void smp_fragment_verdict(int c, int fits);
void smp_fragment_done(uint32_t evt);

/* one link word of a row computed by the reference model */
int sm_row_get(int64_t w, int link, int *status, uint32_t *stub, int *ok);
void sm_row_set(int64_t w, int link, int status, uint32_t stub, int ok);

/* queries */
uint32_t smp_addr_reg(void);
uint32_t smp_data_reg(void);
void smp_data_read(void);
void smp_i2c_sampled(int64_t w, int phase);
void smp_upset(int link, int word, uint32_t data_flips, int errors);
int smp_playing(int64_t w_lo, int64_t w_hi);
void smp_last_write(int64_t *w_lo, int64_t *w_hi);
int64_t smp_stat(int which);

enum {
  SMP_STAT_ROWS = 0,
  SMP_STAT_WORDS,
  SMP_STAT_UNWRITTEN,
  SMP_STAT_STARTS,
  SMP_STAT_PULSE_STARTS,
  SMP_STAT_LOOPS,
  SMP_STAT_ENDS,
  SMP_STAT_STOPS,
  SMP_STAT_PLAY_CORRECTED,
  SMP_STAT_PLAY_UNCORRECTABLE,
  SMP_STAT_SETTLED,
  SMP_STAT_PRUNED,
  SMP_STAT_TIMED,
  SMP_STAT_READ_CORRECTED,
  SMP_STAT_READ_UNCORRECTABLE,
  SMP_STAT_COUNT
};

#ifdef __cplusplus
}
#endif

#endif
