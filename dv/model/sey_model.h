#ifndef SEY_MODEL_H
#define SEY_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SM_LINKS 16
#define SM_SLOTS 4
#define SM_FRAME_WORDS 5
#define SM_K 2
#define SM_CREDITS 60
#define SM_MAX_FRAGMENT 256

/* link word status in an aligned row */
enum { SM_ST_EMPTY = 0, SM_ST_VALID = 1, SM_ST_ERRORED = 2, SM_ST_MASKED = 3 };

/* receiver word status decoded from SD, RX_DV and RX_ER */
enum { SM_RX_NORMAL = 0, SM_RX_LOS = 1, SM_RX_IDLE = 2, SM_RX_CEXT = 3, SM_RX_ERRPROP = 4 };

/* outcomes one link word may take in one row, as a bit set */
enum {
  SM_OK_EXACT = 1,
  SM_OK_MASKED = 2,
  SM_OK_ERR_RCVD = 4,
  SM_OK_ERR_ANY = 8,
  SM_OK_VALID_ANY = 16
};
#define SM_OK_ALL 31

/* per-link model state */
enum {
  SM_LS_UNKNOWN = 0, /* not handed over yet */
  SM_LS_ALIGNED,     /* admitted, checked on every row */
  SM_LS_SEARCH,      /* masked after out of sync, waiting for a confirmed arrival */
  SM_LS_RESTART,     /* flush or slip: errored or masked until readmitted */
  SM_LS_DISABLED,    /* LINK_ENABLE bit clear */
  SM_LS_OUT_OF_RANGE /* outside the span, or new delay outside 0 to 63 + guard */
};

/* fast command decode */
typedef struct {
  int valid;     /* 0 for a dropped double error */
  int corrected; /* single error corrected */
  int l1a;
  int code;
} sm_fcmd_t;

sm_fcmd_t sm_fcmd_decode(uint8_t byte);
uint8_t sm_fcmd_encode(int l1a, int code);
uint32_t sm_crc32_words(const uint32_t *words, int count);

/* life cycle */
void sm_init(void);
void sm_set_verbose(int level);
void sm_core_reset(int64_t w, int64_t t_ps);
void sm_core_release(int64_t w);

/* stimulus */
void sm_link_push(int link, int64_t seq, int k, uint32_t stub, int st0, int st1, int64_t t_pin_ps);
void sm_link_restart(int link, int64_t t_clean_ps);
void sm_link_unknown(int link);
void sm_link_may_slip(int link, int on);
void sm_reg_write(int addr, uint32_t value, int64_t w_lo, int64_t w_hi);
void sm_crossing(int64_t w, int64_t t_ps, int strobe, int byte);
void sm_reg_write_sampled(int addr, uint32_t value, int64_t t_edge_ps);
int sm_ring_error(int64_t w, int link);

/* hand-over of the alignment read through I2C; returns the number of failed checks */
int sm_align(int64_t w, uint32_t align_reference, const uint32_t *link_status, uint32_t link_masked,
             int64_t disc_lo, int64_t disc_hi);

/* observed outputs; each returns the number of failed checks */
int sm_frame(int64_t t_edge_ps, const uint32_t *frame);
void sm_frame_relax(int64_t w_from, int64_t w_to);
void sm_set_learn_reference(int on);
void sm_latency_reset(void);
int64_t sm_link_first_seen(int link);
void sm_axis_present(int last);
int sm_axis_word(uint32_t data, int last, int64_t t_ps);
void sm_axis_abort(void);
int sm_throttle(int64_t w, int throttle);

/* Two outputs: port 0 is m_axis, port 1 m1_axis. A word is reported in the cycle of its handshake,
   after the crossing of that cycle has been reported. Each output's fragments are assembled apart
   and taken in accept order across both. An accept whose fragment one output still holds while the
   other shows a later one is judged at its turn, and its fragment is checked when it arrives. */
#define SM_PORTS 2
int sm_axis_word_port(int port, uint32_t data, int last, int64_t t_ps);
void sm_axis_present_port(int port, int last);
/* the flush of an output acted in crossing w, seen as its valid falling without a handshake */
int sm_output_flushed(int port, int64_t w);
int sm_output_flush_pending(int port);
/* both outputs hold nothing and the builder is idle: accepts still without a fragment are settled as
   dropped by a flush, or reported missing; returns the number of failed checks */
int sm_outputs_idle(void);
long sm_output_stat(int port, int which);
/* counters 232 + port and 234 + port read from the chip; returns the number of failed checks */
int sm_output_check_counters(int port, uint32_t sent, uint32_t dropped);
/* every accept is a fragment received, dropped by a flush, still pending or cleared by a core reset;
   returns the number of failed checks */
int sm_outputs_account(void);
int sm_output_enable(void);
int sm_restart_count(void);

enum {
  SM_OUT_FRAGMENTS = 0, /* fragments received whole */
  SM_OUT_DROPPED,       /* accepts settled as dropped by a flush of the output */
  SM_OUT_WORDS,         /* words accepted */
  SM_OUT_FLUSHES,       /* flushes that acted */
  SM_OUT_COUNTER_SENT,  /* counter 232 + port as the model expects it, before saturation */
  SM_OUT_COUNTER_DROPPED
};

/* queries */
int sm_pending(void);
int sm_outstanding(void);
int64_t sm_expected_shadow_apply(void);
int sm_link_state(int link);
int sm_link_delta(int link);
double sm_link_fifo_lat(int link);
int64_t sm_link_slip_row(int link);
double sm_link_slip_growth(int link);
double sm_row_pin_lat(int64_t w, int link);
int sm_event_counter(void);
int sm_bx(void);
int sm_aligned_crossing(int64_t w);
int64_t sm_phase_edge(int64_t w);
int sm_phase_cycles(int64_t w);
int64_t sm_sampled_write_crossing(void);
int sm_active(int which);
int sm_last_shadow_apply(int64_t *w);
int sm_row_status(int64_t w, int link, uint32_t *stub);
int sm_align_wait(int64_t *w_start, int64_t *w_end);
int64_t sm_realign_done(void);
int sm_shadow_status(void);
int sm_guard(void);

/* results */
int sm_passed(void);
int sm_failed(void);
void sm_fail(const char *what);
void sm_pass(void);
void sm_report(void);
void sm_latency(int link, double *lat_min, double *lat_max, long *count);
long sm_stat(int which);

enum {
  SM_STAT_FRAMES = 0,
  SM_STAT_FRAMES_EXACT,
  SM_STAT_FRAGMENTS,
  SM_STAT_FRAGMENTS_EXACT,
  SM_STAT_LOST,
  SM_STAT_TRUNCATED,
  SM_STAT_STALE,
  SM_STAT_ACCEPTS,
  SM_STAT_ERRORED_WORDS,
  SM_STAT_THROTTLE_CROSSINGS,
  SM_STAT_CROSSINGS,
  SM_STAT_OUT_OF_SYNC,
  SM_STAT_READMIT,
  SM_STAT_WORDS_OUT,
  SM_STAT_RESOLVED,
  SM_STAT_TRUNC_BELOW,
  SM_STAT_TRUNC_AT,
  SM_STAT_TRUNC_ABOVE,
  SM_STAT_OUT_OF_RANGE,
  SM_STAT_RUN_EXACT,
  SM_STAT_RUN_OPEN,
  SM_STAT_RUN_JOINED,
  SM_STAT_RUN_CARRIED,
  SM_STAT_DROPPED,
  SM_STAT_MISSING,
  SM_STAT_MERGE_RULE,
  SM_STAT_MERGE_STATUS,
  SM_STAT_MERGE_WRONG,
  SM_STAT_RESTART_FLAGS,
  SM_STAT_RETURNS_EXACT,
  SM_STAT_RETURNS_BOUNDED,
  SM_STAT_RESET_CLEARED,
  SM_STAT_COUNT
};

enum {
  SM_ACT_DEPTH = 0,
  SM_ACT_WINDOW,
  SM_ACT_ORBIT,
  SM_ACT_OFFSET,
  SM_ACT_TRUNC,
  SM_ACT_ENABLE,
  SM_ACT_GUARD,
  SM_ACT_REF_GUARD
};

/* coordinate conversion tables */
#define SM_COORD_ENTRIES 256
#define SM_ANGLE_BITS 12
#define SM_ANGLE_RESERVED 0xFFFu
/* code word of an entry as the testbench flips it: angle in bits 11:0, check bits in 17:12 */
#define SM_COORD_WORD_MASK 0x3FFFFu

/* The scrubber is followed read by read from a core reset, at most up to the crossing before the last
   one reported, so the stimulus of crossing w must be given before crossing w + 1 is reported. Stimulus
   given later, or a COORD_DATA read with auto-increment while a table is enabled, leaves only bounds
   and candidates until the next core reset. */

/* an entry written and the enable changed, each taking effect in crossing w; a COORD_DATA write given
   through sm_reg_write also takes the free edge of w from the scrubber */
void sm_coord_write(int link, int entry, uint32_t angle, int64_t w);
void sm_coord_enable(uint32_t mask, int64_t w);
/* COORD_DATA and COORD_ADDR bit 30 of a read made in crossing w; returns 1 when exact, 2 when the
   scrubber may or may not have rewritten a double error by then (both values given), 0 when the
   entry is not known */
int sm_coord_read(int link, int entry, int64_t w, uint32_t *data, int *double_error, uint32_t *data_alt,
                  int *double_alt);
/* a read compared with the model; returns the number of failed checks */
int sm_coord_check_read(int link, int entry, int64_t w, uint32_t data, int double_error);

/* bits flipped in the stored code word, seen by every read from crossing w on */
void sm_coord_upset(int link, int entry, uint32_t flips, int64_t w);

/* the path: angle of row w, and the slot stub of a link word of row w with the bits the model knows */
int sm_coord_angle(int64_t w, int link, int entry, uint32_t *angle);
uint32_t sm_coord_slot_stub(int64_t w, int link, uint32_t stub, uint32_t *known);
uint32_t sm_coord_enabled(int64_t w);

/* scrubber: counters 194 and 195 since their last clear and COORD_STATUS, exact while the scrubber is
   followed, else bounds and candidates */
void sm_coord_counters_clear(int64_t w);
void sm_coord_status_clear(int64_t w);
int64_t sm_coord_scrub_bound(int64_t w_from, int64_t w_to);
/* the entry the scrubber reads at the free edge of crossing w, predicted from the stimulus known now;
   returns 0 when that edge makes no scrubber read or the scrubber is not followed */
int sm_coord_scrub_predict(int64_t w, int *link, int *entry);
void sm_coord_counts(int64_t w, int *corrected_min, int *corrected_max, int *uncorrectable_min,
                     int *uncorrectable_max);
int sm_coord_status_candidates(int64_t w);
uint32_t sm_coord_status_candidate(int index);
/* counters and COORD_STATUS read in crossing w; returns the number of failed checks */
int sm_coord_check(int64_t w, uint32_t corrected, uint32_t uncorrectable, uint32_t status);

/* register path: sm_reg_write passes COORD_ENABLE, COORD_ADDR, COORD_DATA, the COORD_STATUS clear
   and the counter clears to the calls above, so a testbench that reports every register write adds
   only the COORD_DATA reads */
void sm_coord_data_read(int64_t w);
uint32_t sm_coord_addr_reg(void);
int sm_coord_check_regs(uint32_t addr_value, uint32_t data_value);

/* hooks in the reference model */
void smc_init(void);
void smc_core_reset(int64_t w);
void smc_crossing(int64_t w, int cycles, int in_reset);
void smc_reg_write(int addr, uint32_t value, int64_t w_lo, int64_t w_hi);

/* readmission range of a searching link from its new delay, measured from pin times */
void sm_guard_range(double autod, int timing_known, int max_delay, int *in_range, int *out_range);
int sm_guard_exact(double autod, int timing_known);

#ifdef __cplusplus
}
#endif

#endif
