#ifndef SEY_MODEL_SEU_H
#define SEY_MODEL_SEU_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* memories in the order of the monitor's ECC events */
enum {
  SM_MEM_DELAY = 0,
  SM_MEM_PATTERN,
  SM_MEM_LATENCY,
  SM_MEM_RING,
  SM_MEM_DESCRIPTOR,
  SM_MEM_SPY,
  SM_MEMORIES
};

#define SM_ECC_DATA_MAX 34
#define SM_ECC_CHECK 7

/* Hsiao check bits of a data word as the specification orders the columns */
uint32_t sm_ecc_check(uint64_t data, int data_bits);
/* syndrome of a stored code word, data bits at the bottom and check bits above them */
uint32_t sm_ecc_syndrome(uint64_t word, int data_bits);

/* expected monitor counts since the last clear */
void sm_seu_clear(void);
void sm_seu_expect_ecc(int memory, int corrected, int uncorrectable);
void sm_seu_expect_cycles(int cycles);
void sm_seu_expect_descriptor_errors(int count);
int64_t sm_seu_expected(int which);

/* a delay-line word upset after it was written; the row that reads it counts it and, for a double
   error, delivers it errored */
int sm_seu_delay_word(int link, uint32_t stub, int errors, int64_t w_now, int64_t w_last);
int sm_seu_delay_row(int link, int64_t w, uint32_t stub, int status);
int sm_seu_delay_open(int64_t w_now);

/* a latency-buffer word of row w upset before it is read in w + D */
int sm_seu_latency_word(int64_t w, int link, int errors, int64_t w_now);
/* a ring word upset; returns the number of outstanding windows that read it */
int sm_seu_ring_word(int64_t w, int link, int errors);
/* a descriptor upset in one or both copies, with the errors in each copy */
int sm_seu_descriptor(int64_t T, int errors_first, int errors_second);

/* Output FIFO words: an upset of word `number` (counted from 0 on its port) whose data part reads
   as `original ^ mask`. The model is handed every word before it assembles the fragment and takes
   back the word as written, after checking the flip; a fragment that held such a word must fail its
   own CRC. */
void sm_seu_output_upset(int port, int64_t number, uint32_t original, uint32_t mask);
uint32_t sm_seu_output_word(int port, int64_t number, uint32_t data, int last);
int64_t sm_seu_output_stat(int which);

/* reset value of a configuration register, from the software header */
uint32_t sm_seu_register_reset(int addr);

/* two-copy upsets: fragments are checked for form and count only */
void sm_seu_set_relaxed(int on);
int sm_seu_relaxed(void);
void sm_seu_relaxed_fragment(uint32_t evt, const uint32_t *f, int n);
int64_t sm_seu_relaxed_stat(int which);

/* hooks in the reference model */
int sm_row_errored(int64_t w, int link);
int sm_descriptor_error(int64_t T);
int sm_ring_error(int64_t w, int link);

enum { SM_SEU_EXP_CYCLES = 2 * SM_MEMORIES, SM_SEU_EXP_DESCRIPTOR, SM_SEU_EXP_COUNT };
enum { SM_OUTPUT_UPSETS = 0, SM_OUTPUT_REPAIRED, SM_OUTPUT_CRC_FAILED, SM_OUTPUT_COUNT };
enum { SM_RELAXED_FRAGMENTS = 0, SM_RELAXED_EVT_JUMPS, SM_RELAXED_DESCRIPTOR, SM_RELAXED_LOST, SM_RELAXED_COUNT };

#ifdef __cplusplus
}
#endif

#endif
