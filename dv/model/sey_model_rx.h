#ifndef SEY_MODEL_RX_H
#define SEY_MODEL_RX_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* word pairing of the link receivers, for the order-slip rule of RX_CONTROL */
void smr_init(void);
void smr_core_reset(void);
void smr_rx_reset(int link);
void smr_reg_write(int addr, uint32_t value, int64_t crossing_start_ps, int64_t cycle_ps);
int smr_push(int link, uint32_t stub, int st0, int st1, int64_t t_pin_ps, int64_t cycle_ps);
int64_t smr_either(void);
int smr_order_slip(void);
int64_t smr_moves(int link);
int64_t smr_order_errors(int link);
int smr_misplaced(int link);

#ifdef __cplusplus
}
#endif

#endif
