#include "sey_model_seu.h"

#include <stdio.h>
#include <string.h>
#include <zlib.h>

#include "sey_model.h"
#include "sey_roc_regs.h"

#define DELAY_PENDING 32
#define OUTPUT_PENDING 16
#define OUTPUT_PORTS 2
/* a delay-line word upset at crossing w is read by a row no later than this */
#define DELAY_REACH 80

typedef struct {
  int link;
  uint32_t stub;
  int errors;
  int64_t w_from, w_by;
} delay_upset_t;

typedef struct {
  int port;
  int64_t number;
  uint32_t original, mask;
} output_upset_t;

typedef struct {
  uLong crc;
  int repaired;
} output_fragment_t;

static struct {
  int64_t expected[SM_SEU_EXP_COUNT];
  output_upset_t output[OUTPUT_PENDING];
  int noutput;
  output_fragment_t fragment[OUTPUT_PORTS];
  int64_t output_stat[SM_OUTPUT_COUNT];
  delay_upset_t delay[DELAY_PENDING];
  int ndelay;
  int relaxed;
  int64_t relaxed_stat[SM_RELAXED_COUNT];
  int have_evt;
  uint32_t last_evt;
} s;

static int popcount(uint32_t v) {
  int c = 0;
  for (; v; v &= v - 1) c++;
  return c;
}

/* column of data bit i: the i-th check-width value with three set bits, then five, then seven */
static uint32_t ecc_column(int index) {
  static const int weights[3] = {3, 5, 7};
  int seen = 0;
  for (int k = 0; k < 3; k++)
    for (uint32_t v = 0; v < (1u << SM_ECC_CHECK); v++)
      if (popcount(v) == weights[k] && seen++ == index) return v;
  return 0;
}

uint32_t sm_ecc_check(uint64_t data, int data_bits) {
  uint32_t check = 0;
  for (int i = 0; i < data_bits; i++)
    if ((data >> i) & 1) check ^= ecc_column(i);
  return check;
}

uint32_t sm_ecc_syndrome(uint64_t word, int data_bits) {
  uint64_t data = word & ((1ull << data_bits) - 1);
  uint32_t stored = (uint32_t)(word >> data_bits) & ((1u << SM_ECC_CHECK) - 1);
  return stored ^ sm_ecc_check(data, data_bits);
}

/* expected counts */

void sm_seu_clear(void) { memset(s.expected, 0, sizeof s.expected); }

void sm_seu_expect_ecc(int memory, int corrected, int uncorrectable) {
  if (memory < 0 || memory >= SM_MEMORIES) return;
  s.expected[2 * memory] += corrected;
  s.expected[2 * memory + 1] += uncorrectable;
}

void sm_seu_expect_cycles(int cycles) { s.expected[SM_SEU_EXP_CYCLES] += cycles; }
void sm_seu_expect_descriptor_errors(int count) { s.expected[SM_SEU_EXP_DESCRIPTOR] += count; }

int64_t sm_seu_expected(int which) {
  if (which < 0 || which >= SM_SEU_EXP_COUNT) return -1;
  /* the counters saturate at 16 bits */
  return s.expected[which] > 0xFFFF ? 0xFFFF : s.expected[which];
}

/* delay lines */

int sm_seu_delay_word(int link, uint32_t stub, int errors, int64_t w_now, int64_t w_last) {
  if (s.ndelay >= DELAY_PENDING) {
    sm_fail("model: too many delay-line upsets waiting for their row");
    return 0;
  }
  delay_upset_t *d = &s.delay[s.ndelay++];
  d->link = link;
  d->stub = stub;
  d->errors = errors;
  d->w_from = w_now;
  d->w_by = w_last;
  return 1;
}

int sm_seu_delay_row(int link, int64_t w, uint32_t stub, int status) {
  for (int i = 0; i < s.ndelay; i++) {
    delay_upset_t *d = &s.delay[i];
    if (d->link != link || d->stub != stub || w < d->w_from) continue;
    if (d->errors == 1)
      sm_seu_expect_ecc(SM_MEM_DELAY, 1, 0);
    else
      sm_seu_expect_ecc(SM_MEM_DELAY, 0, 1);
    int errors = d->errors;
    s.delay[i] = s.delay[--s.ndelay];
    return errors >= 2 ? SM_ST_ERRORED : status;
  }
  return status;
}

/* upsets whose row has not come by their last crossing fail; returns those still waiting */
int sm_seu_delay_open(int64_t w_now) {
  for (int i = 0; i < s.ndelay; i++) {
    delay_upset_t *d = &s.delay[i];
    if (w_now <= d->w_by) continue;
    char what[160];
    snprintf(what, sizeof what, "model: delay-line upset of link %d (stub %08x) at crossing %lld reached no row",
             d->link, d->stub, (long long)d->w_from);
    sm_fail(what);
    s.delay[i--] = s.delay[--s.ndelay];
  }
  return s.ndelay;
}

/* latency buffer, ring and descriptors */

int sm_seu_latency_word(int64_t w, int link, int errors, int64_t w_now) {
  if (w + sm_active(SM_ACT_DEPTH) <= w_now + 1) return 0;
  if (errors >= 2) {
    if (!sm_row_errored(w, link)) return 0;
    sm_seu_expect_ecc(SM_MEM_LATENCY, 0, 1);
  } else {
    sm_seu_expect_ecc(SM_MEM_LATENCY, 1, 0);
  }
  return 1;
}

int sm_seu_ring_word(int64_t w, int link, int errors) {
  int reads = errors >= 2 ? sm_ring_error(w, link) : 0;
  if (errors < 2) {
    /* a single error changes nothing, so the windows are only counted */
    reads = sm_ring_error(w, -1);
  }
  if (errors >= 2)
    sm_seu_expect_ecc(SM_MEM_RING, 0, reads);
  else
    sm_seu_expect_ecc(SM_MEM_RING, reads, 0);
  return reads;
}

/* one event of each kind per descriptor read, however many halves of either copy have errors */
int sm_seu_descriptor(int64_t T, int errors_first, int errors_second) {
  int single = errors_first == 1 || errors_second == 1;
  int fails = errors_first >= 2 || errors_second >= 2;
  sm_seu_expect_ecc(SM_MEM_DESCRIPTOR, single, fails);
  if (errors_first >= 2 && errors_second >= 2) {
    sm_seu_expect_descriptor_errors(1);
    return sm_descriptor_error(T);
  }
  return 1;
}

/* output FIFO words */

void sm_seu_output_upset(int port, int64_t number, uint32_t original, uint32_t mask) {
  if (s.noutput >= OUTPUT_PENDING) {
    sm_fail("model: too many output FIFO upsets outstanding");
    return;
  }
  s.output[s.noutput++] = (output_upset_t){port, number, original, mask};
  s.output_stat[SM_OUTPUT_UPSETS]++;
}

uint32_t sm_seu_output_word(int port, int64_t number, uint32_t data, int last) {
  unsigned char bytes[4];
  if (port < 0 || port >= OUTPUT_PORTS) return data;
  output_fragment_t *f = &s.fragment[port];
  uint32_t raw = data;
  for (int i = 0; i < s.noutput; i++) {
    if (s.output[i].port != port || s.output[i].number != number) continue;
    if (data == (s.output[i].original ^ s.output[i].mask)) {
      sm_pass();
    } else {
      char what[160];
      snprintf(what, sizeof what, "output %d word %lld: %08x, stored %08x with flips %08x", port, (long long)number,
               data, s.output[i].original, s.output[i].mask);
      sm_fail(what);
    }
    data = s.output[i].original;
    f->repaired = 1;
    s.output_stat[SM_OUTPUT_REPAIRED]++;
    s.output[i] = s.output[--s.noutput];
    break;
  }
  if (!last) {
    for (int b = 0; b < 4; b++) bytes[b] = (unsigned char)(raw >> (8 * b));
    f->crc = crc32(f->crc, bytes, 4);
    return data;
  }
  if (f->repaired) {
    if ((uint32_t)f->crc != raw) {
      s.output_stat[SM_OUTPUT_CRC_FAILED]++;
      sm_pass();
    } else {
      sm_fail("model: a fragment with an output FIFO double error passes its CRC");
    }
  }
  f->crc = 0;
  f->repaired = 0;
  return data;
}

int64_t sm_seu_output_stat(int which) {
  if (which < 0 || which >= SM_OUTPUT_COUNT) return -1;
  return s.output_stat[which];
}

/* two-copy upsets */

void sm_seu_set_relaxed(int on) {
  s.relaxed = on;
  s.have_evt = 0;
}

int sm_seu_relaxed(void) { return s.relaxed; }

void sm_seu_relaxed_fragment(uint32_t evt, const uint32_t *f, int n) {
  (void)evt;
  uint32_t got = f[0] & 0xFFFFFF;
  uint32_t flags = (f[n - 2] >> 20) & 0xFF;
  s.relaxed_stat[SM_RELAXED_FRAGMENTS]++;
  if (flags & 0x04) s.relaxed_stat[SM_RELAXED_DESCRIPTOR]++;
  if (flags & 0x02) s.relaxed_stat[SM_RELAXED_LOST]++;
  if (s.have_evt && got != ((s.last_evt + 1) & 0xFFFFFF)) s.relaxed_stat[SM_RELAXED_EVT_JUMPS]++;
  s.have_evt = 1;
  s.last_evt = got;
}

int64_t sm_seu_relaxed_stat(int which) {
  if (which < 0 || which >= SM_RELAXED_COUNT) return -1;
  return s.relaxed_stat[which];
}

uint32_t sm_seu_register_reset(int addr) {
  switch (addr) {
    case SEY_REG_LINK_ENABLE:
      return SEY_LINK_ENABLE_RESET;
    case SEY_REG_PATTERN_ENABLE:
      return SEY_PATTERN_ENABLE_RESET;
    case SEY_REG_LATENCY_DEPTH:
      return SEY_LATENCY_DEPTH_RESET;
    case SEY_REG_WINDOW_SIZE:
      return SEY_WINDOW_SIZE_RESET;
    case SEY_REG_ORBIT_LENGTH:
      return SEY_ORBIT_LENGTH_RESET;
    case SEY_REG_GLOBAL_OFFSET:
      return SEY_GLOBAL_OFFSET_RESET;
    case SEY_REG_SYNC_CONTROL:
      return SEY_SYNC_CONTROL_RESET;
    case SEY_REG_RX_CONTROL:
      return SEY_RX_CONTROL_RESET;
    case SEY_REG_TRUNC_LIMIT:
      return SEY_TRUNC_LIMIT_RESET;
    case SEY_REG_THROTTLE:
      return SEY_THROTTLE_RESET;
    case SEY_REG_PATTERN_CONTROL:
      return SEY_PATTERN_CONTROL_RESET;
    case SEY_REG_ALIGN_TIMEOUT:
      return SEY_ALIGN_TIMEOUT_RESET;
    case SEY_REG_ALIGN_CONTROL:
      return SEY_ALIGN_CONTROL_RESET;
    case SEY_REG_IRQ_MASK:
      return SEY_IRQ_MASK_RESET;
    case SEY_REG_COUNTER_SELECT:
      return SEY_COUNTER_SELECT_RESET;
    case SEY_REG_PRBS_ENABLE:
      return SEY_PRBS_ENABLE_RESET;
    case SEY_REG_SPY_CONTROL:
      return SEY_SPY_CONTROL_RESET;
    case SEY_REG_COORD_ENABLE:
      return SEY_COORD_ENABLE_RESET;
    case SEY_REG_OUTPUT_ENABLE:
      return SEY_OUTPUT_ENABLE_RESET;
    default:
      sm_fail("model: no reset value kept for this register");
      return 0;
  }
}
