#ifndef SEY_MODEL_SPY_H
#define SEY_MODEL_SPY_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* spy capture, called by the reference model */
void sm_spy_init(void);
void sm_spy_core_reset(void);
void sm_spy_reg_write(int addr, uint32_t value, int64_t w_lo, int64_t w_hi);
void sm_spy_crossing(int64_t w, int serve, int byte, int in_reset);
void sm_spy_out_of_sync(int link, int64_t row);

/* a read of SPY_DATA seen over I2C, which moves an auto-incrementing address on */
void sm_spy_data_read(int64_t w);
/* SPY_ADDR and SPY_DATA as they stand now */
uint32_t sm_spy_addr_reg(void);
uint32_t sm_spy_data_reg(void);
/* SPY_STATUS after crossing w, -1 when w is not kept */
int64_t sm_spy_status(int64_t w);
int sm_spy_status_ok(uint32_t value, int64_t w_lo, int64_t w_hi);
/* the word stored at a word address of the last capture: {status, stub} in bits 33:0, -1 if none */
int64_t sm_spy_word(int addr);
/* flips of the stored data bits ({status, stub}) and the number of bits upset in the code word */
void sm_spy_upset(int addr, uint64_t data_flips, int errors);
int64_t sm_spy_stat(int which);

enum {
  SM_SPY_STAT_ARMS = 0,
  SM_SPY_STAT_REARMS,
  SM_SPY_STAT_TRIGGERS,
  SM_SPY_STAT_EARLY,
  SM_SPY_STAT_DONE,
  SM_SPY_STAT_NOT_READY,
  SM_SPY_STAT_READS,
  SM_SPY_STAT_CORRECTED,
  SM_SPY_STAT_UNCORRECTABLE,
  SM_SPY_STAT_OPEN,
  SM_SPY_STAT_IGNORED_COMMANDS,
  SM_SPY_STAT_COUNT
};

#ifdef __cplusplus
}
#endif

#endif
