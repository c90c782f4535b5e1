#include <stdint.h>

#include "sey_roc_regs.h"

/* the simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

enum reg_kind { KIND_UNMAPPED, KIND_RO, KIND_RW, KIND_SHADOW, KIND_WO, KIND_W1C };

struct reg_entry {
  uint32_t addr;
  int kind;
  uint32_t reset;
  uint32_t rw_mask;
};

static const struct reg_entry reg_table[] = {
    {SEY_REG_ID, KIND_RO, SEY_ID_VALUE, 0},
    {SEY_REG_COMMAND, KIND_WO, SEY_COMMAND_RESET, 0},
    {SEY_REG_LINK_ENABLE, KIND_RW, SEY_LINK_ENABLE_RESET, SEY_LINK_BITS_MASK},
    {SEY_REG_PATTERN_ENABLE, KIND_RW, SEY_PATTERN_ENABLE_RESET, SEY_LINK_BITS_MASK},
    {SEY_REG_LATENCY_DEPTH, KIND_SHADOW, SEY_LATENCY_DEPTH_RESET, SEY_LATENCY_DEPTH_MASK},
    {SEY_REG_WINDOW_SIZE, KIND_SHADOW, SEY_WINDOW_SIZE_RESET, SEY_WINDOW_SIZE_MASK},
    {SEY_REG_ORBIT_LENGTH, KIND_SHADOW, SEY_ORBIT_LENGTH_RESET, SEY_ORBIT_LENGTH_MASK},
    {SEY_REG_GLOBAL_OFFSET, KIND_SHADOW, SEY_GLOBAL_OFFSET_RESET, SEY_GLOBAL_OFFSET_MASK},
    {SEY_REG_SYNC_CONTROL, KIND_RW, SEY_SYNC_CONTROL_RESET,
     SEY_SYNC_ERR_CONSECUTIVE_MASK | SEY_SYNC_ERR_IN_SPAN_MASK},
    {SEY_REG_RX_CONTROL, KIND_RW, SEY_RX_CONTROL_RESET, SEY_RX_ORDER_SLIP_MASK},
    {SEY_REG_TRUNC_LIMIT, KIND_RW, SEY_TRUNC_LIMIT_RESET, SEY_TRUNC_LIMIT_MASK},
    {SEY_REG_THROTTLE, KIND_RW, SEY_THROTTLE_RESET, SEY_THROTTLE_HIGH_MASK | SEY_THROTTLE_LOW_MASK},
    {SEY_REG_PATTERN_CONTROL, KIND_RW, SEY_PATTERN_CONTROL_RESET,
     SEY_PATTERN_LAST_MASK | SEY_PATTERN_LOOP | SEY_PATTERN_ON_TEST_PULSE},
    {SEY_REG_ALIGN_TIMEOUT, KIND_RW, SEY_ALIGN_TIMEOUT_RESET, SEY_ALIGN_TIMEOUT_MASK},
    {SEY_REG_ALIGN_CONTROL, KIND_RW, SEY_ALIGN_CONTROL_RESET, SEY_ALIGN_GUARD_MASK},
    {SEY_REG_SHADOW_STATUS, KIND_RO, SEY_SHADOW_STATUS_RESET, 0},
    {SEY_REG_ALIGN_STATUS, KIND_RO, SEY_ALIGN_STATUS_RESET, 0},
    {SEY_REG_ALIGN_REFERENCE, KIND_RO, SEY_ALIGN_REFERENCE_RESET, 0},
    {SEY_REG_LINK_MASKED, KIND_RO, SEY_LINK_MASKED_RESET, 0},
    {SEY_REG_LINK_OUT_OF_RANGE, KIND_RO, SEY_LINK_OUT_OF_RANGE_RESET, 0},
    {SEY_REG_CROSSING, KIND_RO, SEY_CROSSING_RESET, 0},
    {SEY_REG_EVENT_COUNTER, KIND_RO, SEY_EVENT_COUNTER_RESET, 0},
    {SEY_REG_READOUT_STATUS, KIND_RO, SEY_READOUT_STATUS_RESET, 0},
    {SEY_REG_ALARM, KIND_W1C, SEY_ALARM_RESET, 0},
    {SEY_REG_IRQ_MASK, KIND_RW, SEY_IRQ_MASK_RESET, SEY_ALARM_MASK},
    {SEY_REG_SEU_COUNT, KIND_RO, SEY_SEU_COUNT_RESET, 0},
    {SEY_REG_PATTERN_ADDR, KIND_RW, SEY_PATTERN_ADDR_RESET,
     SEY_PATTERN_WORD_MASK | SEY_PATTERN_LINK_MASK | SEY_PATTERN_AUTO_INCREMENT},
    {SEY_REG_PATTERN_DATA, KIND_RW, SEY_PATTERN_DATA_RESET, 0xFFFFFFFFu},
    {SEY_REG_COUNTER_SELECT, KIND_RW, SEY_COUNTER_SELECT_RESET, SEY_COUNTER_INDEX_MASK},
    {SEY_REG_COUNTER_DATA, KIND_RO, SEY_COUNTER_DATA_RESET, 0},
    {SEY_REG_COUNTER_CLEAR, KIND_WO, SEY_COUNTER_CLEAR_RESET, 0},
    {SEY_REG_PRBS_ENABLE, KIND_RW, SEY_PRBS_ENABLE_RESET, SEY_LINK_BITS_MASK},
    {SEY_REG_PRBS_STATUS, KIND_RO, SEY_PRBS_STATUS_RESET, 0},
    {SEY_REG_SPY_CONTROL, KIND_RW, SEY_SPY_CONTROL_RESET,
     SEY_SPY_LINK_MASK | SEY_SPY_SOURCE_MASK | SEY_SPY_PRETRIGGER_MASK},
    {SEY_REG_SPY_STATUS, KIND_RO, SEY_SPY_STATUS_RESET, 0},
    {SEY_REG_SPY_ADDR, KIND_RW, SEY_SPY_ADDR_RESET, SEY_SPY_WORD_MASK | SEY_SPY_AUTO_INCREMENT},
    {SEY_REG_SPY_DATA, KIND_RO, SEY_SPY_DATA_RESET, 0},
    {SEY_REG_COORD_ENABLE, KIND_RW, SEY_COORD_ENABLE_RESET, SEY_LINK_BITS_MASK},
    {SEY_REG_COORD_ADDR, KIND_RW, SEY_COORD_ADDR_RESET,
     SEY_COORD_ENTRY_MASK | SEY_COORD_TABLE_MASK | SEY_COORD_AUTO_INCREMENT},
    {SEY_REG_COORD_DATA, KIND_RW, SEY_COORD_DATA_RESET, SEY_COORD_ANGLE_MASK},
    {SEY_REG_COORD_STATUS, KIND_RO, SEY_COORD_STATUS_RESET, 0},
    {SEY_REG_OUTPUT_ENABLE, KIND_RW, SEY_OUTPUT_ENABLE_RESET, SEY_OUTPUT_ENABLE_MASK},
    {SEY_REG_OUTPUT_STATUS(0), KIND_RO, SEY_OUTPUT_STATUS_RESET(0), 0},
    {SEY_REG_OUTPUT_STATUS(1), KIND_RO, SEY_OUTPUT_STATUS_RESET(1), 0},
};

static const struct reg_entry *find(uint32_t addr) {
  for (unsigned i = 0; i < sizeof reg_table / sizeof reg_table[0]; i++) {
    if (reg_table[i].addr == addr) return &reg_table[i];
  }
  return 0;
}

int sey_reg_kind(int addr) {
  uint32_t a = (uint32_t)addr & 0xFFu;
  const struct reg_entry *entry = find(a);
  if (entry) return entry->kind;
  if (a >= SEY_REG_LINK_STATUS(0) && a <= SEY_REG_LINK_STATUS(SEY_NUM_LINKS - 1)) return KIND_RO;
  if (a >= SEY_REG_LINK_LATCHED(0) && a <= SEY_REG_LINK_LATCHED(SEY_NUM_LINKS - 1)) return KIND_W1C;
  return KIND_UNMAPPED;
}

int sey_reg_mapped(int addr) { return sey_reg_kind(addr) != KIND_UNMAPPED; }

unsigned sey_reg_reset(int addr) {
  const struct reg_entry *entry = find((uint32_t)addr & 0xFFu);
  if (entry) return entry->reset;
  if (((uint32_t)addr & 0xF0u) == SEY_REG_LINK_STATUS_BASE) return SEY_LINK_STATUS_RESET;
  return SEY_LINK_LATCHED_RESET;
}

unsigned sey_reg_rw_mask(int addr) {
  const struct reg_entry *entry = find((uint32_t)addr & 0xFFu);
  return entry ? entry->rw_mask : 0u;
}

unsigned sey_device_address(int pins) { return SEY_I2C_DEVICE((unsigned)pins); }

/* values the units see */
unsigned sey_effective_depth(unsigned value) {
  value = (value & SEY_LATENCY_DEPTH_MASK) >> SEY_LATENCY_DEPTH_SHIFT;
  return value < SEY_LATENCY_DEPTH_MIN ? SEY_LATENCY_DEPTH_MIN : value;
}

unsigned sey_effective_window(unsigned value) {
  value = (value & SEY_WINDOW_SIZE_MASK) >> SEY_WINDOW_SIZE_SHIFT;
  if (value < SEY_WINDOW_SIZE_MIN) return SEY_WINDOW_SIZE_MIN;
  return value > SEY_WINDOW_SIZE_MAX ? SEY_WINDOW_SIZE_MAX : value;
}

unsigned sey_effective_orbit(unsigned value) {
  value = (value & SEY_ORBIT_LENGTH_MASK) >> SEY_ORBIT_LENGTH_SHIFT;
  return value < SEY_ORBIT_LENGTH_MIN ? SEY_ORBIT_LENGTH_MIN : value;
}

unsigned sey_effective_offset(unsigned value) {
  return (value & SEY_GLOBAL_OFFSET_MASK) >> SEY_GLOBAL_OFFSET_SHIFT;
}

static unsigned at_least_one(unsigned value) { return value == 0 ? 1u : value; }

unsigned sey_effective_err_consecutive(unsigned value) {
  return at_least_one((value & SEY_SYNC_ERR_CONSECUTIVE_MASK) >> SEY_SYNC_ERR_CONSECUTIVE_SHIFT);
}

unsigned sey_effective_err_in_span(unsigned value) {
  return at_least_one((value & SEY_SYNC_ERR_IN_SPAN_MASK) >> SEY_SYNC_ERR_IN_SPAN_SHIFT);
}

unsigned sey_effective_order_slip(unsigned value) {
  return at_least_one((value & SEY_RX_ORDER_SLIP_MASK) >> SEY_RX_ORDER_SLIP_SHIFT);
}

unsigned sey_effective_trunc(unsigned value) {
  value = (value & SEY_TRUNC_LIMIT_MASK) >> SEY_TRUNC_LIMIT_SHIFT;
  if (value < SEY_TRUNC_LIMIT_MIN) return SEY_TRUNC_LIMIT_MIN;
  return value > SEY_TRUNC_LIMIT_MAX ? SEY_TRUNC_LIMIT_MAX : value;
}

/* status words as software reads them */
unsigned sey_pack_link_status(unsigned delay, unsigned state, unsigned arrival) {
  return ((delay << SEY_LINK_DELAY_SHIFT) & SEY_LINK_DELAY_MASK) |
         ((state << SEY_LINK_STATE_SHIFT) & SEY_LINK_STATE_MASK) |
         ((arrival << SEY_LINK_ARRIVAL_SHIFT) & SEY_LINK_ARRIVAL_MASK);
}

unsigned sey_pack_align_status(unsigned state, unsigned timeout, unsigned done) {
  return ((state << SEY_ALIGN_STATE_SHIFT) & SEY_ALIGN_STATE_MASK) |
         (timeout ? SEY_ALIGN_TIMEOUT_FLAG : 0u) | (done ? SEY_ALIGN_DONE : 0u);
}

unsigned sey_pack_align_reference(unsigned ref, unsigned bx) {
  return ((ref << SEY_ALIGN_REFERENCE_R_SHIFT) & SEY_ALIGN_REFERENCE_R_MASK) |
         ((bx << SEY_ALIGN_REFERENCE_BX_SHIFT) & SEY_ALIGN_REFERENCE_BX_MASK);
}

unsigned sey_pack_readout_status(unsigned in_use, unsigned throttle, unsigned quiet,
                                 unsigned playing) {
  return ((in_use << SEY_READOUT_IN_USE_SHIFT) & SEY_READOUT_IN_USE_MASK) |
         (throttle ? SEY_READOUT_THROTTLE : 0u) | (quiet ? SEY_READOUT_QUIET : 0u) |
         (playing ? SEY_READOUT_PATTERN_PLAYING : 0u);
}

unsigned sey_pack_spy_status(unsigned armed, unsigned triggered, unsigned done, unsigned bx) {
  return (armed ? SEY_SPY_ARMED : 0u) | (triggered ? SEY_SPY_TRIGGERED : 0u) |
         (done ? SEY_SPY_DONE : 0u) |
         ((bx << SEY_SPY_TRIGGER_BX_SHIFT) & SEY_SPY_TRIGGER_BX_MASK);
}

unsigned sey_pack_spy_addr(unsigned word, unsigned status, unsigned not_ready, unsigned read_error,
                           unsigned auto_increment) {
  return ((word << SEY_SPY_WORD_SHIFT) & SEY_SPY_WORD_MASK) |
         ((status << SEY_SPY_WORD_STATUS_SHIFT) & SEY_SPY_WORD_STATUS_MASK) |
         (not_ready ? SEY_SPY_NOT_READY : 0u) | (read_error ? SEY_SPY_READ_ERROR : 0u) |
         (auto_increment ? SEY_SPY_AUTO_INCREMENT : 0u);
}

unsigned sey_spy_depth(void) { return SEY_SPY_DEPTH; }

/* SPY_CONTROL fields as the spy unit sees them */
unsigned sey_spy_link(unsigned value) {
  return (value & SEY_SPY_LINK_MASK) >> SEY_SPY_LINK_SHIFT;
}

unsigned sey_spy_source(unsigned value) {
  return (value & SEY_SPY_SOURCE_MASK) >> SEY_SPY_SOURCE_SHIFT;
}

unsigned sey_spy_pretrigger(unsigned value) {
  return (value & SEY_SPY_PRETRIGGER_MASK) >> SEY_SPY_PRETRIGGER_SHIFT;
}

unsigned sey_align_guard(unsigned value) {
  return (value & SEY_ALIGN_GUARD_MASK) >> SEY_ALIGN_GUARD_SHIFT;
}

unsigned sey_pack_coord_addr(unsigned table, unsigned entry, unsigned auto_increment) {
  return ((entry << SEY_COORD_ENTRY_SHIFT) & SEY_COORD_ENTRY_MASK) |
         ((table << SEY_COORD_TABLE_SHIFT) & SEY_COORD_TABLE_MASK) |
         (auto_increment ? SEY_COORD_AUTO_INCREMENT : 0u);
}

unsigned sey_pack_coord_status(unsigned latched, unsigned table, unsigned entry) {
  if (!latched) return 0u;
  return SEY_COORD_STATUS_LATCHED |
         ((entry << SEY_COORD_STATUS_ENTRY_SHIFT) & SEY_COORD_STATUS_ENTRY_MASK) |
         ((table << SEY_COORD_STATUS_TABLE_SHIFT) & SEY_COORD_STATUS_TABLE_MASK);
}

unsigned sey_coord_read_error(void) { return SEY_COORD_READ_ERROR; }

unsigned sey_pack_pattern_addr(unsigned link, unsigned word, unsigned auto_increment) {
  return ((word << SEY_PATTERN_WORD_SHIFT) & SEY_PATTERN_WORD_MASK) |
         ((link << SEY_PATTERN_LINK_SHIFT) & SEY_PATTERN_LINK_MASK) |
         (auto_increment ? SEY_PATTERN_AUTO_INCREMENT : 0u);
}

/* counter index space */
int sey_counter_rx(int link, int kind) { return (int)SEY_CNT_RX((unsigned)link, (unsigned)kind); }

int sey_counter_align(int link, int kind) {
  return (int)SEY_CNT_ALIGN((unsigned)link, (unsigned)kind);
}

int sey_counter_mon(int event) { return (int)SEY_CNT_MON((unsigned)event); }

int sey_counter_prbs_error(int link) { return (int)SEY_CNT_PRBS_ERROR((unsigned)link); }

int sey_counter_prbs_lock_loss(int link) { return (int)SEY_CNT_PRBS_LOCK_LOSS((unsigned)link); }

int sey_counter_output_sent(int output) { return (int)SEY_CNT_OUTPUT_SENT((unsigned)output); }

int sey_counter_output_dropped(int output) {
  return (int)SEY_CNT_OUTPUT_DROPPED((unsigned)output);
}

int sey_num_counters(void) { return (int)SEY_NUM_COUNTERS; }

/* OUTPUT_STATUS n */
unsigned sey_pack_output_status(unsigned words, unsigned credits, unsigned run_held,
                                unsigned receiving, unsigned flush_pending, unsigned enabled) {
  return ((words << SEY_OUTPUT_WORDS_SHIFT) & SEY_OUTPUT_WORDS_MASK) |
         ((credits << SEY_OUTPUT_CREDITS_SHIFT) & SEY_OUTPUT_CREDITS_MASK) |
         (run_held ? SEY_OUTPUT_RUN_HELD : 0u) | (receiving ? SEY_OUTPUT_RECEIVING : 0u) |
         (flush_pending ? SEY_OUTPUT_FLUSH_PENDING : 0u) | (enabled ? SEY_OUTPUT_ENABLED : 0u);
}

unsigned sey_flush_command(int output) { return SEY_COMMAND_FLUSH_OUTPUT((unsigned)output); }

/* alarm bit raised by a monitor event, from the alarm table */
unsigned sey_alarm_for_event(int event) {
  unsigned e = (unsigned)event;
  for (unsigned m = 0; m < SEY_NUM_MEMS; m++) {
    if (e == SEY_MON_ECC_CORRECTED(m)) return SEY_ALARM_ECC_CORRECTED;
    if (e == SEY_MON_ECC_UNCORRECTABLE(m)) return SEY_ALARM_ECC_UNCORRECTABLE;
  }
  switch (e) {
    case SEY_MON_SEU: return SEY_ALARM_SEU;
    case SEY_MON_LOST: return SEY_ALARM_EVENT_LOST;
    case SEY_MON_TRUNCATED: return SEY_ALARM_TRUNCATED;
    case SEY_MON_DESC_ERROR: return SEY_ALARM_DESC_ERROR;
    case SEY_MON_EVENT_MISMATCH: return SEY_ALARM_EVENT_MISMATCH;
    case SEY_MON_THROTTLE: return SEY_ALARM_THROTTLE;
    case SEY_MON_LINK_ERROR: return SEY_ALARM_LINK_ERROR;
    case SEY_MON_RX_ERROR: return SEY_ALARM_LINK_ERROR;
    case SEY_MON_OUT_OF_SYNC: return SEY_ALARM_LINK_OUT_OF_SYNC;
    case SEY_MON_FCMD_SINGLE: return SEY_ALARM_FCMD_SINGLE;
    case SEY_MON_FCMD_DOUBLE: return SEY_ALARM_FCMD_DOUBLE;
    case SEY_MON_FCMD_UNUSED: return SEY_ALARM_FCMD_UNUSED;
    case SEY_MON_STROBE_MISSING: return SEY_ALARM_STROBE;
    case SEY_MON_STROBE_MISPLACED: return SEY_ALARM_STROBE;
    case SEY_MON_BC0_MISMATCH: return SEY_ALARM_BC0_MISMATCH;
    case SEY_MON_ALIGN_TIMEOUT: return SEY_ALARM_ALIGN_TIMEOUT;
    case SEY_MON_OUT_OF_RANGE: return SEY_ALARM_OUT_OF_RANGE;
    case SEY_MON_PRBS_ERROR: return SEY_ALARM_PRBS;
    case SEY_MON_PRBS_LOCK_LOSS: return SEY_ALARM_PRBS;
    case SEY_MON_COORD_CORRECTED: return SEY_ALARM_ECC_CORRECTED;
    case SEY_MON_COORD_UNCORRECTABLE: return SEY_ALARM_ECC_UNCORRECTABLE;
    case SEY_MON_OUTPUT_CORRECTED: return SEY_ALARM_ECC_CORRECTED;
    case SEY_MON_OUTPUT_UNCORRECTABLE: return SEY_ALARM_ECC_UNCORRECTABLE;
    case SEY_MON_FRAMING_CORRECTED: return SEY_ALARM_ECC_CORRECTED;
    case SEY_MON_FRAMING_UNCORRECTABLE: return SEY_ALARM_ECC_UNCORRECTABLE;
    default: return 0u;
  }
}

/* command bits */
unsigned sey_command_bits(void) {
  return SEY_COMMAND_REALIGN | SEY_COMMAND_PATTERN_START | SEY_COMMAND_PATTERN_STOP |
         SEY_COMMAND_CLEAR_COUNTERS | SEY_COMMAND_CLEAR_LATCHED | SEY_COMMAND_SPY_ARM |
         SEY_COMMAND_SPY_TRIGGER | SEY_COMMAND_FLUSH_OUTPUT(0) | SEY_COMMAND_FLUSH_OUTPUT(1);
}

unsigned sey_alarm_mask(void) { return SEY_ALARM_MASK; }

unsigned sey_shadow_applied(void) { return SEY_SHADOW_APPLIED; }
unsigned sey_shadow_pending(void) { return SEY_SHADOW_PENDING; }

#ifdef __cplusplus
}
#endif
