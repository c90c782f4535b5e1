#include "sey_model.h"

#include <limits.h>
#include <stddef.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "sey_model_pattern.h"
#include "sey_model_rx.h"
#include "sey_model_prbs.h"
#include "sey_model_spy.h"
#include "sey_model_seu.h"
#include "sey_roc_regs.h"

#ifndef SEY_REG_OUTPUT_ENABLE
#define SEY_REG_OUTPUT_ENABLE 0x34u
#endif
#ifndef SEY_REG_COUNTER_CLEAR
#define SEY_REG_COUNTER_CLEAR 0x24u
#endif
#define COMMAND_FLUSH_SHIFT 7
#define COUNTER_OUTPUT_SENT 232
#define COUNTER_OUTPUT_DROPPED 234
#define COUNTER_MAX 0xFFFFu

#define CROSSING_PS 25000
#define CYCLE_PS (CROSSING_PS / 2)
#define PHASES 256
#define REPHASE_RUN 4
#define SAMPLED 8
#define HIST 8192
/* rows kept for the fragments an output holds through a pause of several thousand crossings */
#define ROWS 16384
#define ACCEPTS 16384
#define MAX_ORBIT 4096
#define NEVER INT64_MAX
#define RUN_ENTRIES 4
#define HELD 256
#define RESETS 256
/* complete fragments waiting at one output for the accepts before them */
#define PORT_QUEUE 1024
/* fragments the DAQ holds back from the merge while the other output holds earlier ones */
#define MERGE_QUEUE 65536
/* accepts judged at their turn whose fragments an output still holds; a FIFO holds at most 102 */
#define DEFERRED 256
#define FRAGMENT_WORDS (SM_MAX_FRAGMENT + 8)
/* A flush of a disabled output waits for the builder to finish the fragment it writes there, at most
   141 words. When the port shows no dropped word the crossing it acted in is bounded by this wait. */
#define FLUSH_WAIT 160
/* accepts looked ahead to tell a missing fragment from a corrupted one */
#define LOOKAHEAD 64
/* an out-of-range link taken from the hand-over whose run the model has not seen confirmed */
#define OOR_HANDED_OVER (-2)
/* a realign-all admits its links this many crossings after its measurement ends */
#define REALIGN_ADMIT 20
/* the lock test of a realign-all starts with a wait count of 8 */
#define LOCK_EARLIEST 8
/* crossings from a FIFO restart to the first word read, for a start that notes up to 32 entries */
#define FIFO_START_LONGEST 34

/* fragment flags */
#define FLAG_TRUNCATED 0x01
#define FLAG_LOST 0x02
#define FLAG_DESCRIPTOR 0x04
#define FLAG_MISMATCH 0x08
#define FLAG_RING 0x20
#define FLAGS_RESTART 0xC0
#define RESTART_SHIFT 6
#define FLAGS_TRAILER_OWN (FLAG_TRUNCATED | FLAG_RING)


typedef struct {
  int present;
  int64_t seq;
  int k;
  uint32_t stub;
  uint8_t st0, st1;
  uint8_t clean; /* normal statuses, order markers right and the word phase in place */
  int64_t t_pin;
} inst_t;

/* search at the delay-line input: the run, its arrival and the confirmation of that arrival */
typedef struct {
  int active;        /* its first word has entered */
  int expect;        /* LSBs the next word must carry while an arrival is held */
  int64_t start_seq;
  int64_t start_t;   /* pin time of its first word */
  int64_t words;
  uint64_t errors;   /* errored words among its last 64, the latest in bit 0 */
  int consec;
  int64_t arrival;   /* index in the run of the word whose crossing is the arrival, -1 none */
  int others;        /* readable markers outside the marker crossing since the last hit or lack, counted to 2 */
  int64_t other;     /* index of the first of them */
  int confirmed;
  int64_t confirm_seq;
  int64_t confirm_t; /* pin time of the word that confirmed the arrival */
  int64_t judge_seq; /* first word after that one not errored for the search, -1 none yet */
  int64_t judge_arrival_seq;
  int64_t held_t;    /* the last confirmation lost: held from held_t until the word sampled at lost_t */
  int64_t lost_t;
  int64_t lost_seq;  /* the word that took it away, -1 none or a word held back */
  int64_t open_t;    /* pin time of the first word that may have ended the run by the count in a block */
  int64_t bound_t;   /* pin time of its first word, of its last errored word or of a word out of step */
  int last_lsb;      /* LSBs of the word before when it passed the status tests, else -1 */
} run_t;

typedef struct {
  inst_t hist[HIST];
  int64_t by_k[MAX_ORBIT][2];
  /* search at the input, followed in pin order */
  run_t run;
  int64_t last_seq;
  int64_t hold_seq; /* a restart of the run: words before this one, or sampled before hold_t, are held back */
  int64_t hold_t;
  int64_t last_push_t;
  /* alignment state */
  int state;
  int64_t delta;
  int consec;
  int span;
  int bc0_missing0;
  int bc0_others;
  int bc0_orbit_valid;
  int64_t search_from_t;
  int64_t oos_w;      /* row of the last out-of-sync declaration, -1 none */
  int64_t restart_clean_t;
  int64_t restart_t0;
  int64_t start_open_t; /* words sampled before this may have been lost to a FIFO start not seen */
  int64_t drain_delta;
  int64_t admit_from; /* first row a search may admit the link in */
  int64_t enable_s;   /* crossing of the LINK_ENABLE set the search follows, -1 none */
  int last_normal;    /* both words of the latest stub normal */
  int64_t entry_c;    /* a stub of sequence seq enters the delay line in crossing seq + entry_c */
  int entry_known;
  int delay;      /* total delay from LINK_STATUS, -1 unknown */
  int skew;       /* automatic delay less the guard, crossings taken off the latency */
  int64_t oor_confirm_t; /* confirmation of the arrival on which the link was last found out of range */
  int64_t moved_t;       /* confirmation of a new arrival met while aligned with the entry unknown, -1 none */
  double fifo_lat; /* crossings from the pin to the delay-line input */
  int have_fifo_lat;
  /* latency in crossings from the second word's pin edge to the frame, less the delay */
  double lat_min, lat_max;
  long lat_count;
  int64_t first_seen_after_search;
  /* receiver FIFO slip left open to the frames */
  int slip_open;
  int64_t slip_row;
  double slip_growth;
} link_t;

typedef struct {
  int64_t w;
  int valid;
  int a;
  int64_t t;
  uint8_t status[SM_LINKS];
  uint32_t stub[SM_LINKS];
  uint8_t ok[SM_LINKS];
  uint8_t res[SM_LINKS]; /* 0 open, 1 shown exact, 2 shown not exact */
  uint8_t drain[SM_LINKS]; /* a word left in the receiver FIFO by a restart */
  int64_t t_pin[SM_LINKS];
  int skew[SM_LINKS];
  int frame_seen;
} row_t;

typedef struct {
  int64_t T;
  int64_t t;
  uint32_t evt;
  int bx;
  int N;
  int D;
  int trunc;
  int64_t rows[8];
  int row_stale[8];
  int nrows;
  int closed;
  uint16_t ring_error[8]; /* links whose ring word of that row has a double error */
  int descriptor_error;   /* both descriptor copies fail to decode */
  int rc;                 /* restart count taken with the event counter */
} accept_t;

enum { Q_FRAGMENT = 0, Q_FLUSH };

/* an accept judged against the credits and runs before its fragment arrived */
typedef struct {
  accept_t a;
  int64_t index;
  int seen;
  uint32_t evt;
  int rc;
} deferred_t;

/* a fragment received whole, or the place of a flush in the output's sequence */
typedef struct {
  int kind;
  int n;
  int overrun;
  int64_t done;               /* crossing of the handshake of the last word */
  int64_t flush_lo, flush_hi; /* crossings the flush may have acted in */
  uint32_t w[FRAGMENT_WORDS];
} qent_t;

typedef struct {
  int64_t seq; /* accept number */
  uint32_t evt;
  int rc;
} daq_t;

typedef struct {
  qent_t q[PORT_QUEUE];
  int64_t head, tail;
  uint32_t frag[FRAGMENT_WORDS];
  int frag_len;
  int frag_overrun;
  int may_hold;     /* enabled at some time since the last core reset or flush */
  int64_t flush_at; /* crossing a taken flush is pending from, -1 none */
  deferred_t held[DEFERRED];
  int64_t held_head, held_tail;
  long fragments, dropped, words, flushes;
  long counter_sent, counter_dropped;
  int64_t counter_hold; /* events up to this crossing are cleared */
  daq_t daq[MERGE_QUEUE];
  int64_t daq_head, daq_tail;
} port_t;

typedef struct {
  int addr;
  uint32_t value;
  int64_t w_lo, w_hi;
} regw_t;

/* a credit or run entry in use: taken in end_lo to end_hi, returned in ret_lo to ret_hi */
typedef struct {
  int64_t end_lo, end_hi;
  int64_t ret_lo, ret_hi;
  int64_t tag; /* accept number plus 1 while its return is still to be seen, else 0 */
} held_t;

typedef struct {
  int addr;
  uint32_t value;
  int64_t t;
} sampled_t;

static struct {
  int verbose;
  int passed, failed;
  long stat[SM_STAT_COUNT];
  /* configuration */
  uint32_t enable;
  uint32_t prbs;
  int depth, window, orbit, offset, trunc;
  int err_consecutive, err_in_span;
  int guard;     /* ALIGN_CONTROL in force */
  int ref_guard; /* guard of the reference in use */
  int old_consecutive, old_in_span;
  int64_t sync_open_hi;
  int thr_high, thr_low;
  int sh_depth, sh_window, sh_orbit, sh_offset;
  int shadow_written;
  int shadow_applied;
  int armed;
  /* realign-all in progress */
  int align_timeout;
  int ra_active; /* 0 none, 1 waiting for lock, 2 measuring, 3 admitting, 4 end not predicted */
  int ra_exact;
  int ra_done;   /* the last realign-all was predicted to its end */
  int ra_guard;  /* guard taken when the realign-all started */
  int ra_timeout;
  int64_t ra_start, ra_end, ra_measured, ra_admit;
  uint32_t ra_part;
  int64_t ra_arrival[SM_LINKS];
  /* runs of the measurement from crossing E, followed in delay-line order up to the admission */
  run_t ra_run[SM_LINKS];
  uint32_t ra_kept;   /* links still confirmed when M + 20 begins */
  uint32_t ra_follow; /* links whose runs are followed in delay-line order */
  /* arrival counter: 0 in crossing arr_w0, in the orbit in force, where the model knows it */
  int arr_known;
  int64_t arr_w0;
  int64_t no_oos_row;
  int64_t apply_at;
  int64_t last_apply;
  /* timing */
  int in_reset;
  int64_t serve_from;
  int64_t w_last;
  int bx, bx_known;
  uint32_t evt;
  int align_known;
  int64_t a_w0;
  int a_k0;
  /* stale boundary */
  int64_t e_lo, e_hi;
  /* a new offset or orbit waiting to reach the aligned stream */
  int64_t stream_at;
  int stream_delta;
  int stream_orbit;
  /* a new orbit masks every link in the row after its application, and the realign-all it starts
     cannot end before a marker reaches the delay line */
  int64_t orbit_masked_row;
  int64_t orbit_realign_t;
  int64_t last_marker_t;
  int realign_untimed;
  /* links and rows */
  link_t links[SM_LINKS];
  row_t rows[ROWS];
  /* readout */
  accept_t acc[ACCEPTS];
  int64_t acc_head, acc_tail, acc_open;
  int64_t accepts_since_reset;
  int64_t completed_since_reset;
  /* credits and runs, judged in accept order as the fragments arrive */
  held_t windows[HELD];
  int nwindows;
  held_t runs[HELD];
  int nruns;
  int run_open;
  int run_unknown; /* after an undecodable descriptor the next accept is taken as seen */
  uint32_t run_next;
  int64_t run_last_lo, run_last_hi;
  int64_t run_last_tag;
  int64_t commit_tag;
  int run_rc;
  int last_rc; /* restart count of the fragment before, in accept order */
  int restarts;
  /* outputs */
  int out_enable;
  port_t ports[SM_PORTS];
  int64_t dropped_since_reset;
  int64_t merge_last;
  int merge_rc;
  int64_t judged_T;
  int64_t resets[RESETS];
  int64_t resets_head, resets_tail;
  int thr_episode;
  int thr_run;
  /* register writes waiting for their crossing */
  regw_t writes[64];
  int nwrites;
  /* crossing phase of the timing unit's flywheel, per crossing */
  int fw_known;
  int64_t fw_next;
  int fw_misplaced;
  int fw_byte_ignored; /* the strobe of this crossing fell in a phase-1 cycle */
  int64_t ph_w[PHASES];
  int64_t ph_edge[PHASES];
  int ph_cycles[PHASES];
  /* register writes known by the edge that samples their last data bit */
  sampled_t sampled[SAMPLED];
  int nsampled;
  int64_t sampled_crossing;
  int64_t last_frame_w;
  int frame_timing_errors;
  int64_t relax_from, relax_to;
  /* investigation aid: take the reference crossing from the first frame instead of the register */
  int debug_link;
  int learn;
  int learn_pending;
  uint32_t learn_ref;
  uint32_t learn_status[SM_LINKS];
  uint32_t learn_masked;
  int64_t learn_lo, learn_hi;
} m;

static link_t *L(int n) { return &m.links[n]; }
static row_t *row_at(int64_t w) { return &m.rows[((w % ROWS) + ROWS) % ROWS]; }
static void realign_start(int64_t w);
static int realign_row(row_t *r, int n);
static void run_reset(run_t *u);
static void runs_clear(void);
static void outputs_reset(int64_t w);
static void outputs_crossing(int64_t w);

void sm_set_verbose(int level) { m.verbose = level; }

/* failures are printed up to a limit for each kind: frames, fragments, others */
static int fail_kind;
static int fail_printed[3];

void sm_fail(const char *what) {
  m.failed++;
  int k = fail_kind;
  fail_printed[k]++;
  if (m.verbose >= 0 && fail_printed[k] <= 25) printf("[model] FAIL: %s\n", what);
  if (m.verbose >= 0 && fail_printed[k] == 25)
    printf("[model] further %s failures are counted only\n", k == 0 ? "frame" : k == 1 ? "fragment" : "other");
}

void sm_pass(void) { m.passed++; }
int sm_passed(void) { return m.passed; }
int sm_failed(void) { return m.failed; }
long sm_stat(int which) { return (which >= 0 && which < SM_STAT_COUNT) ? m.stat[which] : 0; }

static int failf(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
#include <stdarg.h>
static int failf(const char *fmt, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  sm_fail(buf);
  return 1;
}

/* fast command code */

uint8_t sm_fcmd_encode(int l1a, int code) {
  int d0 = code & 1, d1 = (code >> 1) & 1, d2 = (code >> 2) & 1, d3 = l1a & 1;
  int b[8];
  b[0] = d0 ^ d1 ^ d3;
  b[1] = d0 ^ d2 ^ d3;
  b[2] = d0;
  b[3] = d1 ^ d2 ^ d3;
  b[4] = d1;
  b[5] = d2;
  b[6] = d3;
  b[7] = b[0] ^ b[1] ^ b[2] ^ b[3] ^ b[4] ^ b[5] ^ b[6];
  uint8_t v = 0;
  for (int i = 0; i < 8; i++) v |= (uint8_t)(b[i] << i);
  return v;
}

sm_fcmd_t sm_fcmd_decode(uint8_t byte) {
  int b[8];
  for (int i = 0; i < 8; i++) b[i] = (byte >> i) & 1;
  int s1 = b[0] ^ b[2] ^ b[4] ^ b[6];
  int s2 = b[1] ^ b[2] ^ b[5] ^ b[6];
  int s3 = b[3] ^ b[4] ^ b[5] ^ b[6];
  int syn = (s3 << 2) | (s2 << 1) | s1;
  int par = 0;
  for (int i = 0; i < 8; i++) par ^= b[i];
  sm_fcmd_t r = {1, 0, 0, 0};
  if (syn != 0 && par == 0) {
    r.valid = 0;
    return r;
  }
  if (syn != 0) {
    b[syn - 1] ^= 1;
    r.corrected = 1;
  } else if (par) {
    r.corrected = 1;
  }
  r.code = b[2] | (b[4] << 1) | (b[5] << 2);
  r.l1a = b[6];
  return r;
}

uint32_t sm_crc32_words(const uint32_t *words, int count) {
  unsigned char buf[4 * (SM_MAX_FRAGMENT + 8)];
  if (count > SM_MAX_FRAGMENT + 8) count = SM_MAX_FRAGMENT + 8;
  for (int i = 0; i < count; i++) {
    buf[4 * i + 0] = (unsigned char)(words[i] & 0xFF);
    buf[4 * i + 1] = (unsigned char)((words[i] >> 8) & 0xFF);
    buf[4 * i + 2] = (unsigned char)((words[i] >> 16) & 0xFF);
    buf[4 * i + 3] = (unsigned char)((words[i] >> 24) & 0xFF);
  }
  return (uint32_t)crc32(0L, buf, (uInt)(4 * count));
}

/* configuration */

static int clamp_depth(uint32_t v) {
  int d = (int)(v & 0x3FF);
  return d < 8 ? 8 : d;
}
static int clamp_window(uint32_t v) {
  int n = (int)(v & 0xF);
  if (n == 0) return 1;
  return n > 8 ? 8 : n;
}
static int clamp_orbit(uint32_t v) {
  int o = (int)(v & 0xFFF);
  return o < 128 ? 128 : o;
}
static int clamp_trunc(uint32_t v) {
  int t = (int)(v & 0xFF);
  if (t == 0) return 1;
  return t > 128 ? 128 : t;
}

static void config_reset(void) {
  m.enable = SEY_LINK_ENABLE_RESET;
  m.prbs = SEY_PRBS_ENABLE_RESET;
  m.depth = clamp_depth(SEY_LATENCY_DEPTH_RESET);
  m.window = clamp_window(SEY_WINDOW_SIZE_RESET);
  m.orbit = clamp_orbit(SEY_ORBIT_LENGTH_RESET);
  m.offset = SEY_GLOBAL_OFFSET_RESET;
  m.trunc = clamp_trunc(SEY_TRUNC_LIMIT_RESET);
  m.err_consecutive = SEY_SYNC_CONTROL_RESET & SEY_SYNC_ERR_CONSECUTIVE_MASK;
  m.err_in_span = (SEY_SYNC_CONTROL_RESET & SEY_SYNC_ERR_IN_SPAN_MASK) >> SEY_SYNC_ERR_IN_SPAN_SHIFT;
  m.guard = (int)(SEY_ALIGN_CONTROL_RESET & SEY_ALIGN_GUARD_MASK);
  m.sync_open_hi = -1;
  m.thr_high = SEY_THROTTLE_RESET & SEY_THROTTLE_HIGH_MASK;
  m.thr_low = (SEY_THROTTLE_RESET & SEY_THROTTLE_LOW_MASK) >> SEY_THROTTLE_LOW_SHIFT;
  m.sh_depth = m.depth;
  m.sh_window = m.window;
  m.sh_orbit = m.orbit;
  m.sh_offset = m.offset;
  m.stream_orbit = m.orbit;
  m.shadow_written = 0;
  m.shadow_applied = 0;
  m.armed = 0;
  m.apply_at = NEVER;
  m.ra_guard = m.guard;
  m.align_timeout = (int)(SEY_ALIGN_TIMEOUT_RESET & SEY_ALIGN_TIMEOUT_MASK);
  m.ra_active = 0;
  m.ra_done = 0;
  m.ra_start = m.ra_end = -1;
  m.ra_timeout = -1;
  m.no_oos_row = -1;
}

static void link_clear_state(link_t *l) {
  l->state = SM_LS_UNKNOWN;
  l->delta = 0;
  l->consec = 0;
  l->span = 0;
  l->bc0_missing0 = 0;
  l->bc0_others = 0;
  l->bc0_orbit_valid = 0;
  l->search_from_t = 0;
  l->oos_w = -1;
  l->restart_clean_t = 0;
  l->start_open_t = 0;
  l->admit_from = -1;
  l->enable_s = -1;
  l->drain_delta = -1;
  l->delay = -1;
  l->oor_confirm_t = -1;
  l->moved_t = -1;
  l->first_seen_after_search = -1;
  l->slip_open = 0;
  l->slip_row = -1;
  l->slip_growth = 0.0;
}

void sm_init(void) {
  int v = m.verbose;
  /* line buffering keeps the log of a run that is stopped by its time limit */
  setvbuf(stdout, NULL, _IOLBF, 0);
  memset(&m, 0, sizeof m);
  m.verbose = v;
  config_reset();
  smp_init();
  smc_init();
  smr_init();
  sm_prbs_init();
  sm_spy_init();
  for (int n = 0; n < SM_LINKS; n++) {
    link_t *l = L(n);
    for (int k = 0; k < MAX_ORBIT; k++) l->by_k[k][0] = l->by_k[k][1] = -1;
    link_clear_state(l);
    run_reset(&l->run);
    l->last_seq = -1;
    l->lat_min = 1e9;
    l->lat_max = -1e9;
  }
  m.e_lo = 0;
  m.e_hi = NEVER;
  m.stream_at = NEVER;
  m.orbit_masked_row = NEVER;
  m.orbit_realign_t = NEVER;
  m.last_marker_t = -1;
  outputs_reset(-1);
  m.in_reset = 1;
  m.serve_from = NEVER;
  m.w_last = -1;
  m.last_frame_w = -1;
  m.last_apply = -1;
  for (int i = 0; i < PHASES; i++) m.ph_w[i] = -1;
  m.sampled_crossing = -1;
  m.debug_link = getenv("SM_DEBUG_LINK") ? atoi(getenv("SM_DEBUG_LINK")) : -1;
}

void sm_core_reset(int64_t w, int64_t t_ps) {
  (void)t_ps;
  m.in_reset = 1;
  m.serve_from = NEVER;
  m.fw_known = 0;
  m.nsampled = 0;
  config_reset();
  smp_core_reset();
  smc_core_reset(w);
  smr_core_reset();
  sm_prbs_core_reset();
  sm_spy_core_reset();
  m.evt = 0;
  m.bx_known = 0;
  m.align_known = 0;
  /* every FIFO chooses its read point afresh, so pin-to-delay-line times are known again only at the
     next hand-over */
  for (int n = 0; n < SM_LINKS; n++) {
    link_clear_state(L(n));
    L(n)->have_fifo_lat = 0;
    L(n)->entry_known = 0;
  }
  m.ra_active = 0;
  m.ra_done = 0;
  m.arr_known = 0;
  /* fragments not completely received are gone with the core state */
  m.stat[SM_STAT_RESET_CLEARED] += m.acc_tail - m.acc_head;
  for (int p = 0; p < SM_PORTS; p++) m.stat[SM_STAT_RESET_CLEARED] += m.ports[p].held_tail - m.ports[p].held_head;
  m.acc_head = m.acc_tail;
  m.acc_open = m.acc_tail;
  m.accepts_since_reset = 0;
  m.completed_since_reset = 0;
  runs_clear();
  outputs_reset(w);
  m.restarts = 0;
  m.nwrites = 0;
  m.e_lo = w;
  m.e_hi = NEVER;
  m.stream_at = NEVER;
  m.orbit_masked_row = NEVER;
  m.orbit_realign_t = NEVER;
  m.realign_untimed = 0;
  m.learn_pending = 0;
  m.thr_run = 0;
  m.thr_episode = 0;
  m.last_frame_w = -1;
}

void sm_core_release(int64_t w) {
  m.in_reset = 0;
  m.serve_from = w;
  if (w > m.e_lo) m.e_lo = w;
}

/* search at the delay-line input */

static int marker_of(const inst_t *x) { return (int)((x->stub >> 30) & 1); }

static int run_held(const link_t *l, const inst_t *x) { return x->seq < l->hold_seq || x->t_pin < l->hold_t; }

/* arrival counter in crossing c, -1 where the model does not know it */
static int arrival_count(int64_t c) {
  if (!m.arr_known || c < 0) return -1;
  return (int)(((c - m.arr_w0) % m.orbit + m.orbit) % m.orbit);
}

static void run_reset(run_t *u) {
  memset(u, 0, sizeof *u);
  u->arrival = -1;
  u->judge_seq = -1;
  u->held_t = u->lost_t = -1;
  u->lost_seq = -1;
  u->open_t = -1;
  u->last_lsb = -1;
}

static void run_lose(run_t *u, int64_t t, int64_t seq) {
  if (!u->confirmed) return;
  u->confirmed = 0;
  u->held_t = u->confirm_t;
  u->lost_t = t;
  u->lost_seq = seq;
}

static void run_close(run_t *u, int64_t t, int64_t seq) {
  run_lose(u, t, seq);
  u->active = 0;
  u->arrival = -1;
}

static void run_open(run_t *u, const inst_t *x) {
  int64_t held_t = u->held_t, lost_t = u->lost_t, lost_seq = u->lost_seq;
  run_reset(u);
  u->held_t = held_t;
  u->lost_t = lost_t;
  u->lost_seq = lost_seq;
  u->active = 1;
  u->start_seq = x->seq;
  u->start_t = x->t_pin;
  u->bound_t = x->t_pin;
}

/* One word entering the delay line in crossing c (-1 unknown), NULL for one held back by a restart,
   which ends the run as its flag does. While frozen no marker gives the arrival or becomes it, and a
   readable marker outside the marker crossing keeps the next marker crossing from moving the arrival.
   The marker crossing comes every orbit words after the word that gave the arrival. Returns 1 when
   the word is errored for the search. */
static int run_word(run_t *u, const inst_t *x, int64_t c, int frozen, int orbit) {
  if (!x) {
    run_close(u, -1, -1);
    return 1;
  }
  if (!u->active) run_open(u, x);
  int64_t index = u->words++;
  int marker = marker_of(x);
  int lsb = (int)((x->stub >> 28) & 3);
  int held = u->arrival >= 0;
  int at_marker = held && index > u->arrival && (index - u->arrival) % orbit == 0;

  /* A run without an arrival takes a repeated stub as readable, so a word whose LSBs do not follow the
     word before moves the start of the readmission window as an errored word does. */
  if (x->clean && u->last_lsb >= 0 && lsb != ((u->last_lsb + 1) & 3)) u->bound_t = x->t_pin;
  u->last_lsb = x->clean ? lsb : -1;

  /* a marker word is judged by its own 00, any other word by the LSBs expected while an arrival is held,
     00 in its marker crossing */
  if (at_marker) u->expect = 0;
  int readable = x->clean && (marker ? lsb == 0 : !held || lsb == u->expect);
  int errored = !readable || (held && marker != at_marker);

  /* arrival and its confirmation */
  if (!held) {
    if (readable && marker && !frozen) {
      u->arrival = index;
      u->others = 0;
      u->expect = 0;
    }
  } else if (at_marker) {
    if (readable && marker) {
      if (!u->confirmed) {
        u->confirmed = 1;
        u->confirm_seq = x->seq;
        u->confirm_t = x->t_pin;
        u->judge_seq = -1;
      }
      u->others = 0;
    } else if (x->clean && !marker) {
      run_lose(u, x->t_pin, x->seq);
      if (u->others == 1 && !frozen) u->arrival = u->other;
      u->others = 0;
    }
  } else if (readable && marker) {
    if (u->others == 0) u->other = index;
    u->others = frozen ? 2 : u->others + (u->others < 2);
  }
  if (u->confirmed && u->judge_seq < 0 && x->seq > u->confirm_seq && !errored) {
    u->judge_seq = x->seq;
    u->judge_arrival_seq = u->start_seq + u->arrival;
  }
  if (u->arrival >= 0) u->expect = (u->expect + 1) & 3;

  /* run end by the out-of-sync counts */
  u->errors = (u->errors << 1) | (uint64_t)errored;
  if (!errored) {
    u->consec = 0;
    return 0;
  }
  u->bound_t = x->t_pin;
  u->consec++;
  /* Without the arrival counter of the crossing the block is not known, so the last 64 words stand for
     every block the word may fall in. A count reached there only may end the run, which the model
     keeps going and marks open. */
  int count = arrival_count(c);
  int place = count >= 0 ? count % 64 : 63;
  uint64_t block = place == 63 ? ~0ull : (1ull << (place + 1)) - 1;
  int in_block = __builtin_popcountll(u->errors & block);
  if (u->consec >= m.err_consecutive || (count >= 0 && in_block >= m.err_in_span))
    run_close(u, x->t_pin, x->seq);
  else if (count < 0 && in_block >= m.err_in_span && u->open_t < 0)
    u->open_t = x->t_pin;
  return 1;
}

static void run_restart(int n, int64_t seq0, int64_t t0, int receiver);
static void run_restart_at(int n, int64_t c, int64_t t_c);
static void link_restart(int link, int64_t t_clean_ps);

/* link stimulus */

void sm_link_push(int link, int64_t seq, int k, uint32_t stub, int st0, int st1, int64_t t_pin_ps) {
  if (link < 0 || link >= SM_LINKS || seq < 0) return;
  sm_prbs_push(link, stub, st0, st1, t_pin_ps);
  link_t *l = L(link);
  inst_t *e = &l->hist[seq % HIST];
  e->present = 1;
  e->seq = seq;
  e->k = k;
  e->stub = stub;
  e->st0 = (uint8_t)st0;
  e->st1 = (uint8_t)st1;
  e->t_pin = t_pin_ps;
  if (k >= 0 && k < MAX_ORBIT) {
    l->by_k[k][1] = l->by_k[k][0];
    l->by_k[k][0] = seq;
  }
  int normal = st0 == SM_RX_NORMAL && st1 == SM_RX_NORMAL;
  /* a move of the receiver's word phase restarts its FIFO, and its pairs are not clean until the
     phase is right again */
  int64_t either = smr_either();
  int moved = smr_push(link, stub, st0, st1, t_pin_ps, CYCLE_PS);
  if (smr_either() != either)
    failf("link %d: order slip at %lld ps judged by a new RX_CONTROL value in the cycle that may see either",
          link, (long long)t_pin_ps);
  if (smr_misplaced(link)) normal = 0;
  e->clean = (uint8_t)(normal && ((stub >> 31) & 1) == 1 && ((stub >> 15) & 1) == 0);
  if (seq > l->last_seq) l->last_seq = seq;
  if (moved == 1) {
    if (m.verbose) printf("[model] link %d word phase moved at %lld ps\n", link, (long long)t_pin_ps);
    link_restart(link, smr_misplaced(link) ? NEVER : t_pin_ps + CROSSING_PS);
  }
  /* The pairing after a receive restart is not known, so its first phase setting may restart the FIFO.
     The run goes on as if it did not, and the readmission may come a FIFO start later. */
  if (moved == 2) {
    l->entry_known = 0;
    l->start_open_t = t_pin_ps + FIFO_START_LONGEST * CROSSING_PS;
  }
  run_word(&l->run, run_held(l, e) ? NULL : e, l->entry_known ? seq + l->entry_c : -1, 0, m.orbit);
  l->last_push_t = t_pin_ps;
  l->last_normal = st0 == SM_RX_NORMAL && st1 == SM_RX_NORMAL;
  if (((stub >> 30) & 1) && t_pin_ps > m.last_marker_t) m.last_marker_t = t_pin_ps;
}

static void link_restart(int link, int64_t t_clean_ps) {
  link_t *l = L(link);
  if (l->state == SM_LS_DISABLED || l->state == SM_LS_UNKNOWN) return;
  /* entries already in the receiver FIFO may still come out as they were sent */
  l->drain_delta = l->state == SM_LS_ALIGNED ? l->delta : -1;
  /* the restart comes within the current crossing, so every word sampled before its end may be in the FIFO */
  l->restart_t0 = m.w_last >= 0 ? row_at(m.w_last)->t + CROSSING_PS : 0;
  l->state = SM_LS_RESTART;
  l->oos_w = -1;
  l->entry_known = 0;
  l->enable_s = -1;
  l->restart_clean_t = t_clean_ps;
  /* the receive side starts its run afresh */
  if (t_clean_ps == NEVER)
    run_close(&l->run, -1, -1);
  else
    run_restart(link, 0, t_clean_ps, 1);
  l->search_from_t = t_clean_ps;
  l->delay = -1;
  l->oor_confirm_t = -1;
  l->first_seen_after_search = -1;
}

void sm_link_restart(int link, int64_t t_clean_ps) {
  smr_rx_reset(link);
  link_restart(link, t_clean_ps);
}

void sm_link_unknown(int link) {
  if (link < 0) {
    m.realign_untimed = 1;
    m.orbit_realign_t = NEVER;
  }
  for (int n = 0; n < SM_LINKS; n++)
    if (link < 0 || link == n) {
      L(n)->state = SM_LS_UNKNOWN;
      L(n)->delay = -1;
      /* its read point may have moved, so a realign-all is no longer followed through its arrivals */
      L(n)->entry_known = 0;
    }
}

/* An aligned link whose receive clock is off the core frequency can slip its FIFO in any row. The
   frames settle the row, so the link must be shown in every row in which it is delivered as sent. */
void sm_link_may_slip(int link, int on) {
  if (link < 0 || link >= SM_LINKS) return;
  L(link)->slip_open = on && L(link)->state == SM_LS_ALIGNED;
}

int64_t sm_link_slip_row(int link) { return (link >= 0 && link < SM_LINKS) ? L(link)->slip_row : -1; }

double sm_link_slip_growth(int link) { return (link >= 0 && link < SM_LINKS) ? L(link)->slip_growth : 0.0; }

/* instance lookup */

static inst_t *inst_by_seq(int n, int64_t seq) {
  if (seq < 0) return NULL;
  inst_t *e = &L(n)->hist[seq % HIST];
  return (e->present && e->seq == seq) ? e : NULL;
}

/* latest instance with in-orbit index k whose second word was sampled a cycle before t */
static inst_t *inst_by_k(int n, int k, int64_t t) {
  if (k < 0 || k >= MAX_ORBIT) return NULL;
  for (int j = 0; j < 2; j++) {
    inst_t *e = inst_by_seq(n, L(n)->by_k[k][j]);
    if (e && e->t_pin < t - CROSSING_PS / 2 && t - e->t_pin < (int64_t)m.stream_orbit * CROSSING_PS) return e;
  }
  return NULL;
}

static int aligned_crossing(int64_t w) {
  if (!m.align_known) return -1;
  int64_t a = ((int64_t)m.a_k0 + (w - m.a_w0)) % m.stream_orbit;
  if (a < 0) a += m.stream_orbit;
  return (int)a;
}

int sm_aligned_crossing(int64_t w) { return aligned_crossing(w); }

/* status of one received stub checked against aligned crossing a */
static int check_word(const inst_t *e, int a) {
  uint32_t s = e->stub;
  if (e->st0 != SM_RX_NORMAL || e->st1 != SM_RX_NORMAL) return SM_ST_ERRORED;
  if (((s >> 31) & 1) != 1 || ((s >> 15) & 1) != 0) return SM_ST_ERRORED;
  if ((int)((s >> 28) & 3) != (a & 3)) return SM_ST_ERRORED;
  if ((int)((s >> 30) & 1) != (a == 0)) return SM_ST_ERRORED;
  return ((s >> 27) & 1) ? SM_ST_VALID : SM_ST_EMPTY;
}

static double median_fifo_lat(void) {
  double v[SM_LINKS];
  int c = 0;
  for (int n = 0; n < SM_LINKS; n++)
    if (L(n)->have_fifo_lat) v[c++] = L(n)->fifo_lat;
  if (!c) return 2.0;
  for (int i = 0; i < c; i++)
    for (int j = i + 1; j < c; j++)
      if (v[j] < v[i]) {
        double t = v[i];
        v[i] = v[j];
        v[j] = t;
      }
  return v[c / 2];
}

/* the words of link n already pushed from seq on are followed again by its run */
static void run_follow(int n, int64_t seq) {
  link_t *l = L(n);
  for (int64_t q = seq; q <= l->last_seq; q++)
    run_word(&l->run, inst_by_seq(n, q), l->entry_known ? q + l->entry_c : -1, 0, m.orbit);
}

/* The run of link n restarts with the first word from seq0 on that was sampled at t0 or later, and
   the words already pushed from there on are followed again. The clean time of a receiver restart
   replaces the one before, because a stopped clock is given a clean time that never comes and the
   real one once it runs again. */
static void run_restart(int n, int64_t seq0, int64_t t0, int receiver) {
  link_t *l = L(n);
  if (seq0 > l->hold_seq) l->hold_seq = seq0;
  if (receiver || t0 > l->hold_t) l->hold_t = t0;
  run_reset(&l->run);
  int64_t first = l->last_seq + 1;
  while (first > 0 && first > l->last_seq - HIST + 2) {
    inst_t *x = inst_by_seq(n, first - 1);
    if (!x || run_held(l, x)) break;
    first--;
  }
  run_follow(n, first);
}

/* The run of link n restarts with the word entering its delay line in crossing c, which starts at t_c.
   Where the entry is not known the run takes one word more at its start, because a marker there can
   only confirm the arrival early, inside the window of the search. */
static void run_restart_at(int n, int64_t c, int64_t t_c) {
  link_t *l = L(n);
  if (l->entry_known) {
    run_restart(n, c - l->entry_c, 0, 0);
    return;
  }
  double lat = l->have_fifo_lat ? l->fifo_lat : median_fifo_lat();
  run_restart(n, 0, t_c - (int64_t)((lat + 1.5) * CROSSING_PS), 0);
}

/* row computation */

static void predict_by_k(row_t *r, int n, int64_t *delta_out) {
  inst_t *e = (r->a >= 0) ? inst_by_k(n, r->a, r->t) : NULL;
  if (!e) {
    r->ok[n] = SM_OK_ALL;
    r->status[n] = SM_ST_MASKED;
    r->stub[n] = 0;
    if (delta_out) *delta_out = -1;
    return;
  }
  r->status[n] = (uint8_t)check_word(e, r->a);
  r->stub[n] = e->stub;
  r->t_pin[n] = e->t_pin;
  if (delta_out) *delta_out = r->w - e->seq;
}

static void declare_out_of_sync(link_t *l, row_t *r) {
  l->state = SM_LS_SEARCH;
  l->enable_s = -1;
  l->search_from_t = r->t;
  l->oos_w = r->w;
  l->first_seen_after_search = -1;
  m.stat[SM_STAT_OUT_OF_SYNC]++;
  sm_spy_out_of_sync((int)(l - m.links), r->w);
  if (m.verbose) printf("[model] link %d out of sync at row %lld\n", (int)(l - m.links), (long long)r->w);
}

static void row_search(row_t *r, int n);

/* A confirmation of an arrival whose marker would not leave the delay line at aligned crossing 0 gives
   an aligned link another delay, or one out of range. Returns 1 in the row of the crossing in which the
   confirming word enters the delay line. Where that entry is not known, returns 2 in the rows it may
   fall in and 3 in the first row after them. */
static int arrival_moved(const row_t *r, int n) {
  link_t *l = L(n);
  run_t *u = &l->run;
  if (!u->confirmed || u->arrival < 0 || !m.align_known || r->w == m.no_oos_row) return 0;
  if (aligned_crossing(u->start_seq + u->arrival + l->delta) == 0) return 0;
  if (l->entry_known) return u->confirm_seq + l->entry_c == r->w;
  double lat = l->have_fifo_lat ? l->fifo_lat : median_fifo_lat();
  if (r->t < u->confirm_t) return 0;
  if (r->t <= u->confirm_t + (int64_t)((lat + 2) * CROSSING_PS)) {
    l->moved_t = u->confirm_t;
    return 2;
  }
  /* a link admitted after those rows is left as it is */
  return l->moved_t == u->confirm_t ? 3 : 0;
}

static void row_aligned(row_t *r, int n) {
  link_t *l = L(n);
  inst_t *e = inst_by_seq(n, r->w - l->delta);
  if (!e) {
    /* the sender had nothing at that time: the receiver must have restarted */
    r->ok[n] = SM_OK_MASKED | SM_OK_ERR_ANY;
    r->status[n] = SM_ST_MASKED;
    r->stub[n] = 0;
    l->state = SM_LS_RESTART;
    l->search_from_t = r->t;
    l->restart_clean_t = r->t;
    return;
  }
  int st = sm_seu_delay_row(n, r->w, e->stub, check_word(e, r->a));
  r->status[n] = (uint8_t)st;
  r->stub[n] = e->stub;
  r->t_pin[n] = e->t_pin;
  r->ok[n] = SM_OK_EXACT;
  if (l->slip_open) r->ok[n] = SM_OK_EXACT | SM_OK_ERR_ANY | SM_OK_MASKED;
  r->skew[n] = l->delay >= 0 ? l->skew : -1;

  /* out-of-sync rules */
  int errored = st == SM_ST_ERRORED;
  if (errored) m.stat[SM_STAT_ERRORED_WORDS]++;
  if (r->a % 64 == 0) l->span = 0;
  if (r->a == 0) {
    l->bc0_missing0 = ((e->stub >> 30) & 1) == 0;
    l->bc0_others = 0;
    l->bc0_orbit_valid = 1;
  } else if ((e->stub >> 30) & 1) {
    l->bc0_others++;
  }
  int oos = 0;
  if (errored) {
    l->consec++;
    l->span++;
    if (l->consec >= m.err_consecutive) oos = 1;
    if (l->span >= m.err_in_span) oos = 1;
  } else {
    l->consec = 0;
  }
  if (r->a == m.stream_orbit - 1 && l->bc0_orbit_valid) {
    if (l->bc0_missing0 && l->bc0_others == 1) {
      /* the orbit-end word is the one that declares it; it may be delivered errored */
      r->ok[n] = SM_OK_EXACT | SM_OK_ERR_RCVD;
      oos = 1;
    }
  }
  if (r->w == m.no_oos_row) oos = 0;

  /* a new arrival: the word leaving is delivered errored and the link follows the arrival at once */
  int moved = arrival_moved(r, n);
  if (moved == 1) {
    if (!errored) m.stat[SM_STAT_ERRORED_WORDS]++;
    r->status[n] = SM_ST_ERRORED;
    r->ok[n] = SM_OK_EXACT;
    declare_out_of_sync(l, r);
    l->enable_s = r->w;
    if (m.verbose) printf("[model] link %d confirmed a new arrival in row %lld\n", n, (long long)r->w);
    return;
  }
  if (moved == 2) r->ok[n] = SM_OK_ALL;
  if (moved == 3) {
    declare_out_of_sync(l, r);
    l->search_from_t = l->moved_t;
    if (m.verbose)
      printf("[model] link %d confirmed a new arrival by row %lld, entry not known\n", n, (long long)r->w);
    row_search(r, n);
    return;
  }
  if (oos) declare_out_of_sync(l, r);
}

/* A link enabled again in crossing S is followed by its run from the word entering in S. The crossing
   after the one that confirms its arrival gives the verdict, or a later one while the entering word
   is errored for the search, and the row after the verdict is the first with the link. With a clean
   input that is the row of b + orbit + 2, b being the crossing in which its first marker from S on
   entered the delay line. Returns 0 where the model cannot follow it and the search is judged within
   its window. */
static int enable_search(row_t *r, int n) {
  link_t *l = L(n);
  run_t *u = &l->run;
  int64_t s = l->enable_s;
  if (!l->entry_known || !m.align_known || m.ra_active || u->open_t >= 0) return 0;
  if (!inst_by_seq(n, s - l->entry_c)) return 0;
  r->status[n] = SM_ST_MASKED;
  r->stub[n] = 0;
  r->ok[n] = SM_OK_MASKED;
  if (u->judge_seq < 0 || r->w <= u->judge_seq + l->entry_c) return 1;
  int orbit = m.stream_orbit;
  int64_t zero_row = m.a_w0 - m.a_k0;
  int64_t b = u->judge_arrival_seq + l->entry_c;
  int total = (int)(((zero_row - b) % orbit + orbit) % orbit);
  int autod = total - m.offset;
  l->enable_s = -1;
  if (autod < 0 || autod > 63 + m.ref_guard) {
    l->state = SM_LS_OUT_OF_RANGE;
    l->oor_confirm_t = u->confirm_t;
    m.stat[SM_STAT_OUT_OF_RANGE]++;
    if (m.verbose) printf("[model] link %d enabled in crossing %lld found out of range at row %lld\n", n, (long long)s,
                          (long long)r->w);
    return 1;
  }
  l->state = SM_LS_ALIGNED;
  l->delay = total;
  l->skew = autod - m.ref_guard;
  l->delta = l->entry_c + total;
  l->consec = l->span = 0;
  l->bc0_orbit_valid = 0;
  m.stat[SM_STAT_READMIT]++;
  if (m.verbose) printf("[model] link %d enabled in crossing %lld admitted in row %lld\n", n, (long long)s, (long long)r->w);
  row_aligned(r, n);
  return 1;
}

static void row_search(row_t *r, int n) {
  link_t *l = L(n);
  int64_t delta = -1;
  if (l->enable_s >= 0 && enable_search(r, n)) return;
  if (l->state == SM_LS_RESTART && l->drain_delta >= 0) {
    inst_t *e = inst_by_seq(n, r->w - l->drain_delta);
    if (e && e->t_pin < l->restart_t0) {
      r->drain[n] = 1;
      r->status[n] = (uint8_t)check_word(e, r->a);
      r->stub[n] = e->stub;
      r->t_pin[n] = e->t_pin;
      r->ok[n] = SM_OK_EXACT | SM_OK_MASKED | SM_OK_ERR_ANY;
      return;
    }
  }
  predict_by_k(r, n, &delta);
  uint8_t down = (l->state == SM_LS_RESTART) ? (SM_OK_MASKED | SM_OK_ERR_ANY) : SM_OK_MASKED;
  if (delta < 0) {
    r->ok[n] = down;
    r->status[n] = SM_ST_MASKED;
    r->stub[n] = 0;
    return;
  }

  /* a new delay outside 0 to 63 + g keeps the link masked */
  /* the sender's crossing count stops with its clock, so the delay is taken from times */
  double lat = l->have_fifo_lat ? l->fifo_lat : median_fifo_lat();
  double autod = (double)(r->t - r->t_pin[n]) / CROSSING_PS - lat - m.offset;
  int in_range, out_range;
  sm_guard_range(autod, l->have_fifo_lat, 63 + m.ref_guard, &in_range, &out_range);

  int64_t clean_t;
  if (l->state == SM_LS_RESTART)
    clean_t = l->restart_clean_t;
  else
    clean_t = l->search_from_t;
  run_t *u = &l->run;
  /* An out-of-range link stays so while the arrival it was found on stays confirmed, and then searches
     again. One taken from the hand-over before the model saw its run confirmed keeps the first
     confirmation that comes. */
  if (l->state == SM_LS_OUT_OF_RANGE && l->oor_confirm_t == OOR_HANDED_OVER) {
    if (!u->confirmed) {
      r->ok[n] = down;
      return;
    }
    l->oor_confirm_t = u->confirm_t;
  }
  if (l->state == SM_LS_OUT_OF_RANGE) {
    if (u->confirmed && u->confirm_t == l->oor_confirm_t) {
      r->ok[n] = down;
      return;
    }
    l->state = SM_LS_SEARCH;
  }
  /* between the application of a new orbit and its arrival in the aligned stream the run may be
     judged against either orbit, and the realign-all it starts may come first */
  int orbit_pending = m.stream_orbit != m.orbit;
  int orbit_short = m.orbit < m.stream_orbit ? m.orbit : m.stream_orbit;
  int orbit_long = m.orbit > m.stream_orbit ? m.orbit : m.stream_orbit;

  /* The verdict comes in the crossing after the confirmation and the row after it shows the link, so
     no row before the pin time of the confirming word does. The run is followed as the words reach
     the pins, ahead of the delay line, so a confirmation seen lost may still hold there for a few
     crossings. Where a count in a block may have ended the run, the new run of the chip can be
     confirmed from an orbit after that word. */
  int64_t earliest = u->confirmed ? u->confirm_t : NEVER;
  int held = u->lost_t >= 0 && r->t < u->lost_t + (int64_t)((lat + 2) * CROSSING_PS) && u->held_t < earliest;
  /* With the delay-line entry known, a confirmation taken away no later than the crossing after the
     out-of-sync row gave the chip no crossing to readmit the link on it. */
  if (held && l->entry_known && u->lost_seq >= 0 && l->oos_w >= 0 && u->lost_seq + l->entry_c <= l->oos_w + 1)
    held = 0;
  if (held) earliest = u->held_t;
  if (u->active && u->open_t >= 0 && u->open_t + (int64_t)(orbit_short - 1) * CROSSING_PS < earliest)
    earliest = u->open_t + (int64_t)(orbit_short - 1) * CROSSING_PS;
  if (earliest < clean_t) earliest = clean_t;
  /* readmitted within two orbits of the start of clean data or of the last word errored for the search */
  int64_t start = u->bound_t > clean_t ? u->bound_t : clean_t;
  if (l->start_open_t > start) start = l->start_open_t;
  int64_t latest = start + (int64_t)(2 * orbit_long + 6) * CROSSING_PS;
  /* a confirmation that comes after that bound still gives the first row two crossings after the
     confirming word enters the delay line */
  if (u->confirmed && u->confirm_t + (int64_t)((lat + 3) * CROSSING_PS) > latest)
    latest = u->confirm_t + (int64_t)((lat + 3) * CROSSING_PS);
  /* a link put out of sync by a new arrival is readmitted in the crossing after it, or after the first
     word behind it not errored for the search */
  if (l->moved_t >= 0 && u->confirmed && u->confirm_t == l->moved_t && u->judge_seq >= 0) {
    inst_t *j = inst_by_seq(n, u->judge_seq);
    int64_t by = j ? j->t_pin + (int64_t)((lat + 2) * CROSSING_PS) : NEVER;
    if (by < latest) latest = by;
  }

  if (m.debug_link == n && (r->w % 256) == 0)
    printf("[model] debug link %d row %lld state %d delta %lld autod %.2f t %lld earliest %lld latest %lld confirmed %d "
           "at %lld\n",
           n, (long long)r->w, l->state, (long long)delta, autod, (long long)r->t, (long long)earliest, (long long)latest,
           u->confirmed, (long long)u->confirm_t);
  if (out_range && u->confirmed && r->t >= u->confirm_t && r->t >= clean_t && sm_guard_exact(autod, l->have_fifo_lat) &&
      (l->state != SM_LS_OUT_OF_RANGE || l->oor_confirm_t != u->confirm_t)) {
    l->state = SM_LS_OUT_OF_RANGE;
    l->oor_confirm_t = u->confirm_t;
    m.stat[SM_STAT_OUT_OF_RANGE]++;
    if (m.verbose) printf("[model] link %d found out of range at row %lld\n", n, (long long)r->w);
  }
  if (out_range || r->t < earliest || r->w < l->admit_from) {
    r->ok[n] = down;
  } else if (r->t < latest || !in_range || orbit_pending || !u->confirmed) {
    r->ok[n] = (uint8_t)(down | SM_OK_EXACT);
  } else {
    /* must be readmitted by now */
    l->state = SM_LS_ALIGNED;
    l->delta = delta;
    l->consec = l->span = 0;
    l->bc0_orbit_valid = 0;
    m.stat[SM_STAT_READMIT]++;
    r->ok[n] = SM_OK_EXACT;
  }
}

static void compute_row(int64_t w, int64_t t) {
  row_t *r = row_at(w);
  memset(r, 0, sizeof *r);
  r->w = w;
  r->t = t;
  r->valid = 1;
  r->a = aligned_crossing(w);
  if (w == m.orbit_masked_row) {
    for (int n = 0; n < SM_LINKS; n++) {
      r->skew[n] = -1;
      r->t_pin[n] = -1;
      r->status[n] = SM_ST_MASKED;
      r->ok[n] = SM_OK_EXACT;
    }
    return;
  }
  for (int n = 0; n < SM_LINKS; n++) {
    link_t *l = L(n);
    r->skew[n] = -1;
    r->t_pin[n] = -1;
    if (realign_row(r, n)) continue;
    if (r->a < 0) l->state = l->state == SM_LS_DISABLED ? SM_LS_DISABLED : SM_LS_UNKNOWN;
    switch (l->state) {
      case SM_LS_ALIGNED:
        row_aligned(r, n);
        break;
      case SM_LS_SEARCH:
      case SM_LS_OUT_OF_RANGE:
      case SM_LS_RESTART:
        row_search(r, n);
        break;
      case SM_LS_DISABLED:
        r->ok[n] = SM_OK_MASKED;
        r->status[n] = SM_ST_MASKED;
        break;
      default:
        r->ok[n] = SM_OK_ALL;
        r->status[n] = SM_ST_MASKED;
        if (r->a >= 0) predict_by_k(r, n, NULL);
        r->ok[n] = SM_OK_ALL;
        break;
    }
    if (r->ok[n] == SM_OK_EXACT && r->status[n] == SM_ST_MASKED) r->stub[n] = 0;
  }
}

/* register writes */

void sm_reg_write(int addr, uint32_t value, int64_t w_lo, int64_t w_hi) {
  smp_reg_write(addr, value, w_lo, w_hi);
  smc_reg_write(addr, value, w_lo, w_hi);
  sm_prbs_reg_write(addr, value, w_lo, w_hi);
  sm_spy_reg_write(addr, value, w_lo, w_hi);
  if (m.nwrites >= 64) {
    sm_fail("model register write queue full");
    return;
  }
  regw_t *x = &m.writes[m.nwrites++];
  x->addr = addr;
  x->value = value;
  x->w_lo = w_lo;
  x->w_hi = w_hi < w_lo ? w_lo : w_hi;
  /* the row after the crossing of a LINK_ENABLE or PRBS_ENABLE write is the first it changes */
  if (addr == SEY_REG_LINK_ENABLE || addr == SEY_REG_PRBS_ENABLE) x->w_lo = x->w_hi = x->w_hi + 1;
}

/* Applied before the row of S + 1. A cleared link is masked from that row. A set one searches with its
   run started by the word entering in S, and its first marker from S on is confirmed an orbit later at
   the earliest, so it is admitted no earlier than the row of S + orbit + 2. */
static void apply_enable(uint32_t value, int64_t w, int64_t t) {
  for (int n = 0; n < SM_LINKS; n++) {
    link_t *l = L(n);
    int was = ((m.enable & ~m.prbs) >> n) & 1, now = (value >> n) & 1;
    if (was == now) continue;
    if (!now) {
      l->state = SM_LS_DISABLED;
      l->delay = -1;
      continue;
    }
    if (l->state != SM_LS_DISABLED) continue;
    l->state = SM_LS_SEARCH;
    l->search_from_t = t - CROSSING_PS;
    run_restart_at(n, w - 1, t - CROSSING_PS);
    l->admit_from = w + m.orbit + 1;
    l->enable_s = w - 1;
    l->first_seen_after_search = -1;
  }
}

/* A realign-all is followed to its end for links whose delay-line entry is known. The rows from its
   start are masked until it admits the links, or until its earliest end where that end cannot be
   followed. */

/* a link in PRBS mode takes no part in a realign-all */
static uint32_t enabled_links(void) { return m.enable & ~m.prbs & 0xFFFF; }

static void realign_start(int64_t w) {
  m.ra_active = 1;
  m.ra_exact = 1;
  m.ra_done = 0;
  m.ra_start = w;
  m.ra_end = -1;
  m.ra_measured = -1;
  m.ra_admit = -1;
  m.ra_timeout = -1;
  m.no_oos_row = w;
}

/* a link is locked when its FIFO runs and the word entering its delay line in crossing w is normal */
static int link_locked(int n, int64_t w, int64_t t) {
  link_t *l = L(n);
  if (l->state == SM_LS_RESTART) return 0;
  if (l->entry_known) {
    inst_t *x = inst_by_seq(n, w - l->entry_c);
    return x && x->st0 == SM_RX_NORMAL && x->st1 == SM_RX_NORMAL;
  }
  return t - l->last_push_t <= CROSSING_PS && l->last_normal;
}

/* Links in the span still confirmed when M + 20 begins are admitted, and a confirmed one outside it is
   out of range unless the word entering in M + 20 is errored for the search. The runs followed through
   the measurement go on at the pins. */
static void realign_admit(int64_t w, int64_t t, uint32_t errored) {
  int orbit = m.orbit;
  int p[SM_LINKS];
  int best = -1, best_cnt = 0, best_m = 0;
  for (int n = 0; n < SM_LINKS; n++) p[n] = m.ra_arrival[n] >= 0 ? (int)(m.ra_arrival[n] % orbit) : -1;
  for (int i = 0; i < SM_LINKS; i++) {
    if (p[i] < 0) continue;
    int cnt = 0, mx = 0;
    for (int j = 0; j < SM_LINKS; j++) {
      if (p[j] < 0) continue;
      int d = ((p[j] - p[i]) % orbit + orbit) % orbit;
      if (d < 64) {
        cnt++;
        if (d > mx) mx = d;
      }
    }
    if (cnt > best_cnt) {
      best = i;
      best_cnt = cnt;
      best_m = mx;
    }
  }
  int R = (p[best] + best_m + m.ra_guard) % orbit;
  for (int n = 0; n < SM_LINKS; n++) {
    link_t *l = L(n);
    if (!((enabled_links() >> n) & 1)) continue;
    int d = p[n] >= 0 ? ((p[n] - p[best]) % orbit + orbit) % orbit : -1;
    l->consec = l->span = 0;
    l->bc0_orbit_valid = 0;
    l->first_seen_after_search = -1;
    int kept = (m.ra_kept >> n) & 1;
    if ((m.ra_follow >> n) & 1) {
      l->run = m.ra_run[n];
      run_follow(n, w - l->entry_c);
    }
    if (d >= 0 && d < 64 && kept) {
      l->state = SM_LS_ALIGNED;
      l->delay = ((R - p[n]) % orbit + orbit) % orbit + m.offset;
      l->skew = l->delay - m.offset - m.ra_guard;
      l->delta = l->entry_c + l->delay;
    } else {
      l->state = d >= 64 && kept && !((errored >> n) & 1) ? SM_LS_OUT_OF_RANGE : SM_LS_SEARCH;
      l->delay = -1;
      l->search_from_t = t;
      l->oor_confirm_t = l->state == SM_LS_OUT_OF_RANGE ? m.ra_run[n].confirm_t : -1;
    }
  }
  m.ref_guard = m.ra_guard;
  m.align_known = 1;
  m.a_w0 = m.ra_arrival[best] + ((R - p[best]) % orbit + orbit) % orbit + m.offset;
  m.a_k0 = 0;
  m.stream_orbit = orbit;
  m.e_lo = m.e_hi = w + 1;
  m.realign_untimed = 0;
  m.orbit_realign_t = NEVER;
  m.ra_done = 1;
  if (m.verbose)
    printf("[model] realign-all from crossing %lld: lock wait ended in %lld, measured in %lld, rows from %lld "
           "admitted\n",
           (long long)m.ra_start, (long long)m.ra_end, (long long)m.ra_measured, (long long)w);
}

/* The runs of the measurement are followed from E in delay-line order, for every enabled link whose
   entry is known. The last word taken is the one that entered in w - 1. Returns 0 where a link taking
   part has an entry the model does not know, or a run it may not have ended where the chip did. */
static int realign_runs(int64_t w, int frozen, uint32_t *errored) {
  for (int n = 0; n < SM_LINKS; n++) {
    if (!((m.ra_follow >> n) & 1)) continue;
    link_t *l = L(n);
    int part = ((m.ra_part & enabled_links()) >> n) & 1;
    if (!l->entry_known || !((enabled_links() >> n) & 1)) {
      if (part) return 0;
      m.ra_follow &= ~(1u << n);
      continue;
    }
    inst_t *x = inst_by_seq(n, w - 1 - l->entry_c);
    if (x && run_held(l, x)) x = NULL;
    if (run_word(&m.ra_run[n], x, w - 1, frozen, m.orbit)) *errored |= 1u << n;
    if (part && m.ra_run[n].open_t >= 0) return 0;
  }
  return 1;
}

static void realign_step(int64_t w, int64_t t) {
  if (w == m.ra_start) m.ra_guard = m.guard;
  if (m.ra_active == 1 && w > m.ra_start) {
    int64_t count = w - m.ra_start - 1;
    if (count > 65535) count = 65535;
    uint32_t locked = 0;
    for (int n = 0; n < SM_LINKS; n++)
      if (((enabled_links() >> n) & 1) && link_locked(n, w, t)) locked |= 1u << n;
    int limit = m.align_timeout < LOCK_EARLIEST ? LOCK_EARLIEST : m.align_timeout;
    if (count >= LOCK_EARLIEST && locked == enabled_links()) {
      m.ra_timeout = 0;
    } else if (count >= limit) {
      m.ra_timeout = 1;
    } else {
      return;
    }
    m.ra_end = w;
    m.ra_part = locked;
    m.ra_kept = 0;
    m.ra_follow = 0;
    for (int n = 0; n < SM_LINKS; n++) {
      m.ra_arrival[n] = -1;
      run_reset(&m.ra_run[n]);
      if (((locked >> n) & 1) && !L(n)->entry_known) m.ra_exact = 0;
      if (((enabled_links() >> n) & 1) && L(n)->entry_known) m.ra_follow |= 1u << n;
      /* every run starts afresh with the word entering in E */
      run_restart_at(n, w, t);
    }
    m.ra_active = m.ra_exact ? 2 : 4;
    if (m.verbose && !m.ra_exact)
      printf("[model] realign-all from crossing %lld: lock wait ended in %lld or earlier, not followed further\n",
             (long long)m.ra_start, (long long)w);
    return;
  }
  if (m.ra_active == 2 && w > m.ra_end) {
    uint32_t errored = 0;
    if (!realign_runs(w, 0, &errored)) {
      m.ra_active = 4;
      return;
    }
    int all = 1, any = 0;
    for (int n = 0; n < SM_LINKS; n++) {
      if (!((m.ra_part >> n) & 1) || !((enabled_links() >> n) & 1)) continue;
      if (m.ra_run[n].confirmed)
        any = 1;
      else
        all = 0;
    }
    if (!all && w < m.ra_end + 2 * (int64_t)m.orbit + 2) return;
    m.ra_measured = w;
    /* each link gives the arrival its run holds at the start of M, once confirmed */
    for (int n = 0; n < SM_LINKS; n++) {
      run_t *u = &m.ra_run[n];
      if (((m.ra_part >> n) & 1) && ((enabled_links() >> n) & 1) && u->confirmed)
        m.ra_arrival[n] = u->start_seq + u->arrival + L(n)->entry_c;
    }
    if (!any) {
      realign_start(w);
      m.no_oos_row = -1;
      return;
    }
    /* a link taking part with no arrival when the measurement ends stays masked and searches */
    m.ra_active = 3;
    m.ra_admit = w + REALIGN_ADMIT;
    return;
  }
  /* from M to M + 20 no marker gives the arrival or becomes it */
  if (m.ra_active == 3 && w <= m.ra_admit + 1) {
    uint32_t errored = 0;
    if (!realign_runs(w, 1, &errored)) {
      m.ra_active = 4;
      return;
    }
    if (w == m.ra_admit)
      for (int n = 0; n < SM_LINKS; n++)
        if (m.ra_run[n].confirmed && m.ra_arrival[n] >= 0) m.ra_kept |= 1u << n;
    if (w == m.ra_admit + 1) {
      m.ra_active = 0;
      realign_admit(w, t, errored);
    }
  }
}

/* Every enabled link is masked from the row after the start of a realign-all until it admits them.
   Where the end is not followed, rows after the earliest end stay open until the hand-over. */
static int realign_row(row_t *r, int n) {
  if (!m.ra_active || r->w <= m.ra_start || !((enabled_links() >> n) & 1)) return 0;
  r->status[n] = SM_ST_MASKED;
  r->stub[n] = 0;
  r->ok[n] = SM_OK_MASKED;
  if (m.ra_active == 4) {
    /* No arrival is confirmed before the marker an orbit after the first one from E, so M comes at
       E + orbit + 1 at the earliest and the rows stay open from M + 21 on until the hand-over, however
       late the markers were. Where a FIFO read point is unknown the earliest end of the wait is taken,
       because lock is then judged from arrival times alone and may be seen a crossing or two late.
       The runs of such a realign-all go on at the pins without the arrivals frozen from M. */
    int64_t wait_end = m.ra_end >= 0 && m.ra_exact ? m.ra_end : m.ra_start + LOCK_EARLIEST + 1;
    int64_t earliest = wait_end + m.orbit + REALIGN_ADMIT + 2;
    if (m.ra_measured >= 0) earliest = m.ra_measured + REALIGN_ADMIT + 1;
    if (r->w >= earliest) {
      r->ok[n] = SM_OK_ALL;
      L(n)->state = SM_LS_UNKNOWN;
    }
  }
  return 1;
}

/* the crossing in which the last realign-all admitted its links, when the model followed it there */
int64_t sm_realign_done(void) { return m.ra_done && !m.ra_active ? m.ra_admit : -1; }

int sm_align_wait(int64_t *w_start, int64_t *w_end) {
  if (w_start) *w_start = m.ra_start;
  if (w_end) *w_end = m.ra_end;
  return m.ra_timeout;
}

int sm_shadow_status(void) { return (m.shadow_applied ? 1 : 0) | (m.shadow_written ? 2 : 0); }
int sm_guard(void) { return m.guard; }

static void output_counter_clear(int port, int sent, int dropped, int64_t w);
static void output_flush_command(int port, int64_t w);
static void output_enable_write(uint32_t value, int64_t w);

static void apply_writes(int64_t w, int64_t t) {
  for (int i = 0; i < m.nwrites; i++) {
    regw_t *x = &m.writes[i];
    if (w < x->w_hi) continue;
    switch (x->addr) {
      case SEY_REG_COMMAND:
        if (x->value & SEY_COMMAND_REALIGN) realign_start(w);
        if (x->value & SEY_COMMAND_CLEAR_COUNTERS)
          for (int p = 0; p < SM_PORTS; p++) output_counter_clear(p, 1, 1, w);
        for (int p = 0; p < SM_PORTS; p++)
          if ((x->value >> (COMMAND_FLUSH_SHIFT + p)) & 1) output_flush_command(p, w);
        break;
      case SEY_REG_COUNTER_CLEAR:
        for (int p = 0; p < SM_PORTS; p++) {
          int index = (int)(x->value & 0xFF);
          if (index == COUNTER_OUTPUT_SENT + p) output_counter_clear(p, 1, 0, w);
          if (index == COUNTER_OUTPUT_DROPPED + p) output_counter_clear(p, 0, 1, w);
        }
        break;
      case SEY_REG_OUTPUT_ENABLE:
        output_enable_write(x->value, w);
        break;
      case SEY_REG_LINK_ENABLE:
        /* a link in PRBS mode is masked as a disabled one */
        apply_enable(x->value & ~m.prbs, w, t);
        m.enable = x->value & 0xFFFF;
        break;
      case SEY_REG_PRBS_ENABLE:
        apply_enable(m.enable & ~x->value, w, t);
        m.prbs = x->value & 0xFFFF;
        break;
      case SEY_REG_LATENCY_DEPTH:
        m.sh_depth = clamp_depth(x->value);
        m.shadow_written = 1;
        m.shadow_applied = 0;
        break;
      case SEY_REG_WINDOW_SIZE:
        m.sh_window = clamp_window(x->value);
        m.shadow_written = 1;
        m.shadow_applied = 0;
        break;
      case SEY_REG_ORBIT_LENGTH:
        m.sh_orbit = clamp_orbit(x->value);
        m.shadow_written = 1;
        m.shadow_applied = 0;
        break;
      case SEY_REG_GLOBAL_OFFSET:
        m.sh_offset = (int)(x->value & 0x1F);
        m.shadow_written = 1;
        m.shadow_applied = 0;
        break;
      case SEY_REG_SYNC_CONTROL:
        m.err_consecutive = (int)(x->value & 0xFF) ? (int)(x->value & 0xFF) : 1;
        m.err_in_span = (int)((x->value >> 8) & 0xFF) ? (int)((x->value >> 8) & 0xFF) : 1;
        break;
      case SEY_REG_TRUNC_LIMIT:
        m.trunc = clamp_trunc(x->value);
        break;
      case SEY_REG_RX_CONTROL:
        smr_reg_write(x->addr, x->value, t - CYCLE_PS, CYCLE_PS);
        break;
      case SEY_REG_ALIGN_TIMEOUT:
        m.align_timeout = (int)(x->value & SEY_ALIGN_TIMEOUT_MASK);
        break;
      case SEY_REG_ALIGN_CONTROL:
        m.guard = (int)(x->value & SEY_ALIGN_GUARD_MASK);
        break;
      case SEY_REG_THROTTLE:
        m.thr_high = (int)(x->value & 0x7F);
        m.thr_low = (int)((x->value >> 8) & 0x7F);
        break;
      default:
        break;
    }
    m.writes[i] = m.writes[--m.nwrites];
    i--;
  }
}

/* shadow configuration */

static int window_open_or_pending(int64_t q) {
  for (int64_t i = m.acc_tail - 1; i >= m.acc_head && i >= m.acc_tail - 64; i--) {
    accept_t *a = &m.acc[i % ACCEPTS];
    if (a->T + SM_K + a->N - 1 >= q && a->T <= q) return 1;
    if (a->T + SM_K + 8 < q) break;
  }
  return 0;
}

static void forget_alignment(void) {
  m.align_known = 0;
  for (int n = 0; n < SM_LINKS; n++)
    if (L(n)->state != SM_LS_DISABLED) L(n)->state = SM_LS_UNKNOWN;
}

static void apply_shadow(int64_t w, int64_t t) {
  int old_offset = m.offset;
  int old_orbit = m.orbit;
  m.depth = m.sh_depth;
  m.window = m.sh_window;
  m.orbit = m.sh_orbit;
  m.offset = m.sh_offset;
  m.armed = 0;
  m.apply_at = NEVER;
  m.shadow_written = 0;
  m.shadow_applied = 1;
  m.last_apply = w;
  /* only a new global offset or orbit length makes the aligned stream discontinuous, from the row
     two crossings on */
  if (m.orbit != old_orbit || m.offset != old_offset) {
    m.stream_at = w + 2;
    m.stream_delta = m.offset - old_offset;
  }
  if (m.orbit != old_orbit) {
    /* row w keeps the old delays and counts in the old orbit, and the new orbit starts a realign-all;
       the arrival counter is known again from the next hand-over */
    m.orbit_masked_row = w + 1;
    m.arr_known = 0;
    realign_start(w);
    /* the realign-all cannot end before an arrival, and lock is judged 8 crossings into it, so no marker
       sampled before t - 4 crossings can end it. That bounds its discontinuity unless another
       realign-all is already running. */
    int other_running = m.e_hi == NEVER || m.realign_untimed;
    m.orbit_realign_t = other_running ? NEVER : t - 4 * CROSSING_PS;
  }
  if (m.verbose) printf("[model] shadow applied at crossing %lld\n", (long long)w);
}

static void apply_stream_change(int64_t w) {
  int delta = m.stream_delta;
  int orbit_changed = m.stream_orbit != m.orbit;
  m.stream_at = NEVER;
  m.stream_orbit = m.orbit;
  /* the row of this crossing is the first counted, and it is written in the next */
  m.e_lo = m.e_hi = w + 1;
  if (orbit_changed) {
    /* the realign-all started by the new orbit ends at a time only the hand-over shows, and that end
       is a discontinuity too */
    m.e_hi = NEVER;
    forget_alignment();
    return;
  }
  if (delta == 0 || !m.align_known) return;
  int a = aligned_crossing(w);
  m.a_w0 = w;
  m.a_k0 = (int)(((a - delta) % m.orbit + m.orbit) % m.orbit);
  for (int n = 0; n < SM_LINKS; n++) {
    link_t *l = L(n);
    if (l->state == SM_LS_ALIGNED) l->delta += delta;
    if (l->delay >= 0) l->delay += delta;
  }
}

int sm_last_shadow_apply(int64_t *w) {
  if (w) *w = m.last_apply;
  return m.last_apply >= 0;
}

int64_t sm_expected_shadow_apply(void) { return m.apply_at; }

/* readout */

static int row_stale(int64_t rw);

static void do_accept(int64_t T, int64_t t) {
  if (m.acc_tail - m.acc_head >= ACCEPTS - 1) {
    sm_fail("model accept queue overflow");
    return;
  }
  accept_t *a = &m.acc[m.acc_tail % ACCEPTS];
  memset(a, 0, sizeof *a);
  a->T = T;
  a->t = t;
  a->evt = m.evt & 0xFFFFFF;
  a->bx = m.bx_known ? m.bx : -1;
  a->N = m.window;
  a->D = m.depth;
  a->trunc = m.trunc;
  a->rc = m.restarts;
  m.acc_tail++;
  m.accepts_since_reset++;
  m.evt = (m.evt + 1) & 0xFFFFFF;
  m.stat[SM_STAT_ACCEPTS]++;
}

static void do_reads(int64_t w) {
  int64_t rd = w - m.depth;
  for (int64_t i = m.acc_open; i < m.acc_tail; i++) {
    accept_t *a = &m.acc[i % ACCEPTS];
    if (a->closed) {
      if (i == m.acc_open) m.acc_open++;
      continue;
    }
    if (w < a->T + SM_K) break;
    a->row_stale[a->nrows] = row_stale(rd);
    a->rows[a->nrows++] = rd;
    if (a->nrows >= a->N) {
      a->closed = 1;
      if (i == m.acc_open) m.acc_open++;
    }
  }
}

/* credits and runs */

static void runs_clear(void) {
  m.nwindows = 0;
  m.nruns = 0;
  m.run_open = 0;
  m.run_unknown = 0;
  m.run_last_tag = 0;
  m.judged_T = -1;
  m.resets_head = m.resets_tail = 0;
  m.last_rc = 0;
}

/* an event-counter reset or Resync, kept until the accepts around it are judged */
static void note_reset(int64_t w) {
  if (m.resets_tail - m.resets_head >= RESETS) m.resets_head++;
  m.resets[m.resets_tail++ % RESETS] = w;
}

/* credits free in crossing c, at least and at most */
static int credits_min(int64_t c) {
  int held = 0;
  for (int i = 0; i < m.nwindows; i++) held += m.windows[i].ret_hi > c;
  return SM_CREDITS - held;
}

static int credits_max(int64_t c) {
  int held = 0;
  for (int i = 0; i < m.nwindows; i++) held += m.windows[i].ret_lo > c;
  return SM_CREDITS - held;
}

/* run entries free in crossing c, counting those owed to ended runs not yet written */
static int entries_min(int64_t c) {
  int held = 0;
  for (int i = 0; i < m.nruns; i++) held += m.runs[i].end_lo <= c && m.runs[i].ret_hi > c;
  return RUN_ENTRIES - held;
}

static int entries_max(int64_t c) {
  int held = 0;
  for (int i = 0; i < m.nruns; i++) held += m.runs[i].end_hi <= c && m.runs[i].ret_lo > c;
  return RUN_ENTRIES - held;
}

static void held_add(held_t *list, int *count, held_t h) {
  if (*count >= HELD) {
    sm_fail("model list of credits or run entries in use full");
    return;
  }
  list[(*count)++] = h;
}

static void held_prune(held_t *list, int *count, int64_t c) {
  int k = 0;
  for (int i = 0; i < *count; i++)
    if (list[i].ret_hi > c) list[k++] = list[i];
  *count = k;
}

/* an accept judged: resets before it and entries returned by then are dropped */
static void run_judged(int64_t T) {
  m.judged_T = T;
  while (m.resets_head < m.resets_tail && m.resets[m.resets_head % RESETS] <= T) m.resets_head++;
  held_prune(m.windows, &m.nwindows, T);
  held_prune(m.runs, &m.nruns, T);
}

enum { OUT_WINDOW = 1, OUT_LOST_NEW = 2, OUT_LOST_RUN = 4 };

/* outcomes allowed for an accept, given the accepts before it as seen */
/* Between two accepts credits and run entries are only returned, so an open run has ended by crossing
   c exactly when a credit and two run entries are free in c, unless a reset ended it before. */
static int run_outcomes(const accept_t *a, int64_t *first_reset, int64_t *last_reset) {
  int64_t T = a->T;
  int out = 0;
  *first_reset = *last_reset = NEVER;
  if (m.run_unknown) return OUT_WINDOW | OUT_LOST_NEW | OUT_LOST_RUN;
  if (!m.run_open) {
    if (credits_max(T) >= 1) out |= OUT_WINDOW;
    if (credits_min(T) <= 0) out |= OUT_LOST_NEW;
    return out;
  }
  int open = 1, by_credit = 0, by_reset = 0;
  for (int64_t i = m.resets_head; i < m.resets_tail; i++) {
    int64_t r = m.resets[i % RESETS];
    if (r <= m.judged_T || r > T) continue;

    /* ended by a credit in a crossing before the reset */
    if (open && r - 1 > m.judged_T && credits_max(r - 1) >= 1 && entries_max(r - 1) >= 2) {
      by_credit = 1;
      if (credits_min(r - 1) >= 1 && entries_min(r - 1) >= 2) open = 0;
    }

    /* a reset that finds no run entry free leaves the run open */
    if (open && entries_max(r) >= 1) {
      by_reset = 1;
      if (*first_reset == NEVER) *first_reset = r;
      *last_reset = r;
      if (entries_min(r) >= 1) open = 0;
    }
  }
  if (open) {
    int may_end = credits_max(T) >= 1 && entries_max(T) >= 2;
    int must_end = credits_min(T) >= 1 && entries_min(T) >= 2;
    if (may_end) out |= OUT_WINDOW;
    if (!must_end) out |= OUT_LOST_RUN;
  }
  if (by_credit) out |= OUT_WINDOW;
  if (by_reset) {
    if (credits_max(T) >= 1) out |= OUT_WINDOW;
    if (credits_min(T) <= 0) out |= OUT_LOST_NEW;
  }
  return out;
}

/* a return known only within bounds that reach into the crossings from to to */
static int held_open_in(const held_t *h, int64_t from, int64_t to) {
  return h->ret_lo <= to && h->ret_hi > from && h->ret_lo != h->ret_hi;
}

/* The crossing in which an open run ended, searched from the crossing after the last accept judged.
   Returns -1 when a return or an earlier run end is known only within bounds. */
static int64_t run_end_exact(int64_t from, int64_t to) {
  for (int i = 0; i < m.nwindows; i++)
    if (held_open_in(&m.windows[i], from, to)) return -1;
  for (int i = 0; i < m.nruns; i++)
    if (held_open_in(&m.runs[i], from, to) || m.runs[i].end_lo != m.runs[i].end_hi) return -1;
  for (int64_t c = from; c <= to; c++) {
    int reset = 0;
    for (int64_t i = m.resets_head; i < m.resets_tail; i++) reset |= m.resets[i % RESETS] == c;
    int entries = entries_min(c);
    if (credits_min(c) >= 1 && entries >= 2) return c;
    if (reset && entries >= 1) return c;
  }
  return -1;
}

/* the run state after the accept, from the outcome seen; done_lo to done_hi is the crossing in which
   the fragment's return was made: its last word accepted, or the flush that dropped it */
static void run_commit(const accept_t *a, int seen, uint32_t evt, int64_t first_reset, int64_t last_reset,
                       int64_t done_lo, int64_t done_hi) {
  if (m.run_open && seen != OUT_LOST_RUN) {
    /* entry of the ended run, which a new run follows only after a reset */
    held_t h;
    h.end_lo = m.judged_T + 1;
    h.end_hi = a->T;
    if (seen == OUT_LOST_NEW && first_reset != NEVER) {
      h.end_lo = first_reset;
      h.end_hi = last_reset;
    }
    int64_t end = run_end_exact(h.end_lo, h.end_hi);
    if (end >= 0) h.end_lo = h.end_hi = end;
    /* returned with the run's last fragment */
    h.ret_lo = m.run_last_lo;
    h.ret_hi = m.run_last_hi;
    h.tag = m.run_last_tag;
    if (!h.tag) m.stat[h.ret_lo == h.ret_hi ? SM_STAT_RETURNS_EXACT : SM_STAT_RETURNS_BOUNDED]++;
    held_add(m.runs, &m.nruns, h);
  }
  if (seen == OUT_WINDOW) {
    held_t h;
    h.end_lo = h.end_hi = a->T;
    h.ret_lo = done_lo;
    h.ret_hi = done_hi;
    h.tag = m.commit_tag;
    if (!h.tag) m.stat[h.ret_lo == h.ret_hi ? SM_STAT_RETURNS_EXACT : SM_STAT_RETURNS_BOUNDED]++;
    held_add(m.windows, &m.nwindows, h);
    m.run_open = 0;
    m.run_unknown = 0;
    m.last_rc = a->rc;
  } else {
    if (seen == OUT_LOST_NEW || !m.run_open) m.run_rc = a->rc;
    m.run_open = 1;
    m.run_next = (evt + 1) & 0xFFFFFF;
    m.run_last_lo = done_lo;
    m.run_last_hi = done_hi;
    m.run_last_tag = m.commit_tag;
    m.last_rc = m.run_rc;
  }
  run_judged(a->T);
}

/* The return of a deferred accept has been seen, or its fragment dropped, in done_lo to done_hi. Until
   then it cannot come before the crossing in progress, since every last word is seen as it is accepted. */
static void held_settle(int64_t tag, int64_t done_lo, int64_t done_hi) {
  held_t *lists[2] = {m.windows, m.runs};
  int counts[2] = {m.nwindows, m.nruns};
  for (int k = 0; k < 2; k++)
    for (int i = 0; i < counts[k]; i++) {
      held_t *h = &lists[k][i];
      if (h->tag != tag) continue;
      h->ret_lo = done_lo;
      h->ret_hi = done_hi;
      h->tag = 0;
      m.stat[done_lo == done_hi ? SM_STAT_RETURNS_EXACT : SM_STAT_RETURNS_BOUNDED]++;
    }
  if (m.run_last_tag == tag) {
    m.run_last_lo = done_lo;
    m.run_last_hi = done_hi;
    m.run_last_tag = 0;
  }
}

static void held_refresh(void) {
  for (int i = 0; i < m.nwindows; i++)
    if (m.windows[i].tag && m.windows[i].ret_lo < m.w_last) m.windows[i].ret_lo = m.w_last;
  for (int i = 0; i < m.nruns; i++)
    if (m.runs[i].tag && m.runs[i].ret_lo < m.w_last) m.runs[i].ret_lo = m.w_last;
  if (m.run_last_tag && m.run_last_lo < m.w_last) m.run_last_lo = m.w_last;
}

/* crossing phase */

static int phase_index(int64_t w) { return (int)(((w % PHASES) + PHASES) % PHASES); }

/* Only a strobe in phase 0 or one cycle late is followed. Any other offset leaves the phase unknown
   until the next strobe sets it again, because the crossing count of the testbench would no longer
   match the flywheel. */
static void flywheel(int64_t w, int64_t t, int strobe) {
  int cycles = 2;
  int64_t edge = -1;
  if (m.in_reset) {
    m.fw_known = 0;
  } else if (!m.fw_known && strobe) {
    m.fw_known = 1;
    m.fw_next = t;
    m.fw_misplaced = 0;
  }
  m.fw_byte_ignored = 0;
  if (m.fw_known) {
    edge = m.fw_next;
    if (!strobe || t == edge) {
      m.fw_misplaced = 0;
    } else if (t == edge + CYCLE_PS) {
      m.fw_byte_ignored = 1;
      if (++m.fw_misplaced == REPHASE_RUN) {
        cycles = 3;
        m.fw_misplaced = 0;
      }
    } else {
      m.fw_known = 0;
      edge = -1;
    }
  }
  if (edge >= 0) m.fw_next = edge + cycles * CYCLE_PS;
  int i = phase_index(w);
  m.ph_w[i] = w;
  m.ph_edge[i] = edge;
  m.ph_cycles[i] = edge >= 0 ? cycles : 0;
}

int64_t sm_phase_edge(int64_t w) {
  int i = phase_index(w);
  return m.ph_w[i] == w ? m.ph_edge[i] : -1;
}

int sm_phase_cycles(int64_t w) {
  int i = phase_index(w);
  return m.ph_w[i] == w ? m.ph_cycles[i] : 0;
}

/* A write whose last data bit is sampled in the cycle that ends at t_edge_ps acts in the crossing
   after the one holding that cycle. A flywheel crossing starts a cycle before the strobe that reports
   it, so a sample beyond the last crossing reported waits for the next one. */
static int resolve_sampled(const sampled_t *x) {
  int64_t edge = sm_phase_edge(m.w_last);
  if (edge < 0) {
    failf("register %02x sampled at %lld ps while the crossing phase is unknown", x->addr, (long long)x->t);
    return 1;
  }
  if (x->t >= edge + sm_phase_cycles(m.w_last) * CYCLE_PS) return 0;
  if (x->t < edge) {
    failf("register %02x sampled at %lld ps, reported after crossing %lld began", x->addr, (long long)x->t,
          (long long)m.w_last);
    return 1;
  }
  /* the pattern model times its writes from the sampling crossing */
  smp_i2c_sampled(m.w_last, (int)((x->t - edge) / CYCLE_PS));
  sm_reg_write(x->addr, x->value, m.w_last + 1, m.w_last + 1);
  m.sampled_crossing = m.w_last + 1;
  return 1;
}

void sm_reg_write_sampled(int addr, uint32_t value, int64_t t_edge_ps) {
  if (m.nsampled >= SAMPLED) {
    sm_fail("model queue of sampled register writes full");
    return;
  }
  sampled_t *x = &m.sampled[m.nsampled];
  x->addr = addr;
  x->value = value;
  x->t = t_edge_ps;
  m.sampled_crossing = -1;
  if (!resolve_sampled(x)) m.nsampled++;
}

static void resolve_pending_sampled(void) {
  for (int i = 0; i < m.nsampled; i++)
    if (resolve_sampled(&m.sampled[i])) {
      m.sampled[i--] = m.sampled[--m.nsampled];
    }
}

int64_t sm_sampled_write_crossing(void) { return m.sampled_crossing; }

void sm_crossing(int64_t w, int64_t t_ps, int strobe, int byte) {
  if (m.w_last >= 0 && w != m.w_last + 1) failf("model crossing %lld follows %lld", (long long)w, (long long)m.w_last);
  m.w_last = w;
  m.stat[SM_STAT_CROSSINGS]++;
  flywheel(w, t_ps, strobe);
  resolve_pending_sampled();
  /* a re-phase restarts every FIFO and its realign-all is left to the hand-over */
  if (sm_phase_cycles(w) == 3)
    for (int n = 0; n < SM_LINKS; n++) L(n)->entry_known = 0;

  /* the crossing counter of the application crossing still counts in the old orbit, and the step
     after it uses the new length */
  if (m.bx_known) m.bx = m.bx + 1 >= m.orbit ? 0 : m.bx + 1;

  /* a shadow write landing in the crossing of the application stays pending */
  if (m.apply_at == w) apply_shadow(w, t_ps);
  apply_writes(w, t_ps);
  outputs_crossing(w);
  if (m.stream_at == w) apply_stream_change(w);
  realign_step(w, t_ps);

  /* commands */
  /* the byte of a misplaced strobe is ignored */
  int serve = !m.in_reset && w >= m.serve_from && strobe && !m.fw_byte_ignored;
  if (serve) {
    sm_fcmd_t c = sm_fcmd_decode((uint8_t)byte);
    if (c.valid) {
      switch (c.code) {
        case 2:
          m.bx = 0;
          m.bx_known = 1;
          break;
        case 3:
          m.evt = 0;
          m.restarts = (m.restarts + 1) & 3;
          note_reset(w);
          break;
        case 4:
          m.evt = 0;
          m.restarts = (m.restarts + 1) & 3;
          note_reset(w);
          m.armed = 1;
          /* out-of-range links search again as after a LINK_ENABLE set in w + 2, and every other
             link keeps its run */
          for (int n = 0; n < SM_LINKS; n++) {
            link_t *l = L(n);
            if (l->state != SM_LS_OUT_OF_RANGE) continue;
            l->state = SM_LS_SEARCH;
            l->search_from_t = t_ps + 2 * CROSSING_PS;
            l->admit_from = w + 4 + m.orbit;
            l->oor_confirm_t = -1;
            l->enable_s = -1;
            run_restart_at(n, w + 2, t_ps + 2 * CROSSING_PS);
          }
          break;
        default:
          break;
      }
      if (c.l1a) do_accept(w, t_ps);
    }
  }

  if (!m.in_reset) compute_row(w, t_ps);
  else {
    row_t *r = row_at(w);
    memset(r, 0, sizeof *r);
    r->w = w;
    r->t = t_ps;
  }
  smp_crossing(w, serve, byte, m.in_reset);
  smc_crossing(w, sm_phase_cycles(w), m.in_reset);
  sm_prbs_crossing(w, t_ps, m.in_reset);
  sm_spy_crossing(w, serve, byte, m.in_reset);
  do_reads(w);

  /* shadow configuration waits for a crossing with no window open or pending */
  if (m.armed && m.apply_at == NEVER && !window_open_or_pending(w)) m.apply_at = w + 1;
}

/* hand-over of alignment */

void sm_set_learn_reference(int on) { m.learn = on; }

int sm_align(int64_t w, uint32_t align_reference, const uint32_t *link_status, uint32_t link_masked,
             int64_t disc_lo, int64_t disc_hi) {
  int fails = 0;
  if (m.learn && !m.learn_pending) {
    m.learn_pending = 1;
    m.learn_ref = align_reference;
    memcpy(m.learn_status, link_status, sizeof m.learn_status);
    m.learn_masked = link_masked;
    m.learn_lo = disc_lo;
    m.learn_hi = disc_hi;
    return 0;
  }
  int R = (int)(align_reference & 0xFFF);
  int ref_bx = (int)((align_reference >> 16) & 0xFFF);
  int orbit = m.orbit;
  int p[SM_LINKS], state[SM_LINKS], delay[SM_LINKS];
  for (int n = 0; n < SM_LINKS; n++) {
    delay[n] = (int)(link_status[n] & 0x7F);
    state[n] = (int)((link_status[n] >> 8) & 3);
    p[n] = (int)((link_status[n] >> 12) & 0xFFF);
  }

  /* reference from the spans of the locked links */
  int best = -1, best_cnt = 0, best_m = 0;
  for (int i = 0; i < SM_LINKS; i++) {
    if (state[i] != 1 && state[i] != 2) continue;
    int cnt = 0, mx = 0;
    for (int j = 0; j < SM_LINKS; j++) {
      if (state[j] != 1 && state[j] != 2) continue;
      int d = ((p[j] - p[i]) % orbit + orbit) % orbit;
      if (d < 64) {
        cnt++;
        if (d > mx) mx = d;
      }
    }
    if (cnt > best_cnt) {
      best = i;
      best_cnt = cnt;
      best_m = mx;
    }
  }
  /* the guard in force when the realign-all started, the reset value for the one after a core reset */
  int g = m.ra_guard;
  if (best >= 0) {
    int r_exp = (p[best] + best_m + g) % orbit;
    if (r_exp != R) fails += failf("ALIGN_REFERENCE R %d, spans of the arrivals give %d", R, r_exp);
    for (int j = 0; j < SM_LINKS; j++) {
      if (state[j] != 1 && state[j] != 2) continue;
      int d = ((p[j] - p[best]) % orbit + orbit) % orbit;
      int in_span = d < 64;
      if (in_span != (state[j] == 1))
        fails += failf("link %d state %d, but it is %s the span", j, state[j], in_span ? "inside" : "outside");
    }
  }
  for (int n = 0; n < SM_LINKS; n++) {
    int en = (m.enable >> n) & 1;
    if (!en && state[n] != 3) fails += failf("link %d disabled, LINK_STATUS state %d", n, state[n]);
    if (en && state[n] == 3) fails += failf("link %d enabled, LINK_STATUS state disabled", n);
    int masked = (link_masked >> n) & 1;
    if ((state[n] == 1) == masked) fails += failf("link %d state %d, LINK_MASKED bit %d", n, state[n], masked);
    if (state[n] == 1) {
      int autod = ((R - p[n]) % orbit + orbit) % orbit;
      if (autod < g || autod > 63 + g)
        fails += failf("link %d automatic delay %d outside %d to %d", n, autod, g, 63 + g);
      if (delay[n] != autod + m.offset)
        fails += failf("link %d total delay %d, expected %d + offset %d", n, delay[n], autod, m.offset);
    }
  }
  if (!m.bx_known) fails += failf("hand-over with the crossing counter unknown (no crossing-counter reset)");

  /* the model takes the reference and each link's status */
  if (m.bx_known) {
    m.align_known = 1;
    m.a_w0 = m.w_last;
    m.a_k0 = ((m.bx - ref_bx) % orbit + orbit) % orbit;
  }
  if (m.ra_done) {
    /* the realign-all was followed to its end, which the polls must bracket */
    if (m.ra_admit < disc_lo - 2 || m.ra_admit > disc_hi)
      fails += failf("realign-all done in crossing %lld by the model, ALIGN_STATUS showed it between %lld and %lld",
                     (long long)m.ra_admit, (long long)disc_lo, (long long)disc_hi);
    m.ra_done = 0;
  } else {
    /* the first row counted lies between two crossings after the last poll that did not show done and
       one after the poll that did, and it is written a crossing later */
    m.e_lo = disc_lo;
    m.e_hi = disc_hi + 2;
  }
  m.ra_active = 0;
  m.orbit_realign_t = NEVER;
  m.realign_untimed = 0;
  m.ref_guard = g;
  row_t probe;
  memset(&probe, 0, sizeof probe);
  probe.w = w;
  probe.a = aligned_crossing(w);
  probe.t = row_at(w - 1)->t + CROSSING_PS;
  for (int n = 0; n < SM_LINKS; n++) {
    link_t *l = L(n);
    link_clear_state(l);
    switch (state[n]) {
      case 1: {
        int64_t d = -1;
        predict_by_k(&probe, n, &d);
        if (d < 0) {
          fails += failf("link %d aligned but no stub matches its aligned crossing", n);
          l->state = SM_LS_UNKNOWN;
          break;
        }
        l->state = SM_LS_ALIGNED;
        l->delta = d;
        l->delay = delay[n];
        l->skew = ((R - p[n]) % orbit + orbit) % orbit - g;
        l->entry_c = d - delay[n];
        l->entry_known = 1;
        l->fifo_lat = (double)(probe.t - probe.t_pin[n]) / CROSSING_PS - delay[n];
        l->have_fifo_lat = 1;
        if (l->fifo_lat < 0 || l->fifo_lat > 4)
          fails += failf("link %d: %g crossings from pin to delay-line input", n, l->fifo_lat);
        break;
      }
      case 3:
        l->state = SM_LS_DISABLED;
        break;
      case 2:
        l->state = SM_LS_OUT_OF_RANGE;
        l->search_from_t = probe.t;
        l->oor_confirm_t = l->run.confirmed ? l->run.confirm_t : OOR_HANDED_OVER;
        break;
      default:
        l->state = SM_LS_SEARCH;
        l->search_from_t = probe.t;
        break;
    }
  }

  /* the arrival counter from the marker crossings of the aligned links, which must agree with the
     counter the model followed since the hand-over before */
  int found = 0, agree = 1;
  int64_t w0 = 0;
  for (int n = 0; n < SM_LINKS; n++) {
    link_t *l = L(n);
    int64_t seq = l->by_k[0][0];
    if (state[n] != 1 || l->state != SM_LS_ALIGNED || seq < 0) continue;
    int64_t c = seq + l->entry_c;
    if (m.arr_known && arrival_count(c) != p[n])
      fails += failf("link %d arrival %d, the arrival counter is %d in crossing %lld of its marker", n, p[n],
                     arrival_count(c), (long long)c);
    if (!found) w0 = c - p[n];
    else if ((c - p[n] - w0) % orbit != 0) agree = 0;
    found = 1;
  }
  m.arr_known = found && agree;
  m.arr_w0 = w0;
  if (m.verbose && found && !agree) printf("[model] hand-over: the aligned links disagree on the arrival counter\n");
  if (!fails) sm_pass();
  return fails;
}

/* trigger frames */

typedef struct {
  int valid, link;
  uint32_t stub;
  int q;
} slot_t;

static uint64_t get_bits(const uint32_t *v, int lo, int width) {
  uint64_t r = 0;
  for (int i = 0; i < width; i++) {
    int b = lo + i;
    r |= (uint64_t)((v[b / 32] >> (b % 32)) & 1) << i;
  }
  return r;
}

static int slot_before(int qa, int la, int qb, int lb) { return qa > qb || (qa == qb && la < lb); }

/* a converted slot, bit 31 clear, carries the quality in bits 29:26 */
static int slot_quality(uint32_t stub) { return (int)((stub >> ((stub >> 31) ? 23 : 26)) & 0xF); }

static int top4(const int *cand, const uint32_t *stub, int *out) {
  int n = 0;
  int used[SM_LINKS] = {0};
  for (int s = 0; s < SM_SLOTS; s++) {
    int best = -1;
    for (int l = 0; l < SM_LINKS; l++) {
      if (!cand[l] || used[l]) continue;
      int q = (int)((stub[l] >> 23) & 0xF);
      if (best < 0 || slot_before(q, l, (int)((stub[best] >> 23) & 0xF), best)) best = l;
    }
    if (best < 0) break;
    used[best] = 1;
    out[n++] = best;
  }
  return n;
}

static uint8_t eff_ok(const row_t *r, int n) {
  uint8_t ok = r->ok[n];
  if (r->res[n] == 1) ok = SM_OK_EXACT;
  if (r->res[n] == 2 && (ok & ~SM_OK_EXACT)) ok &= (uint8_t)~SM_OK_EXACT;
  return ok;
}

void sm_frame_relax(int64_t w_from, int64_t w_to) {
  m.relax_from = w_from;
  m.relax_to = w_to;
}

void sm_latency_reset(void) {
  for (int n = 0; n < SM_LINKS; n++) {
    L(n)->lat_min = 1e9;
    L(n)->lat_max = -1e9;
    L(n)->lat_count = 0;
  }
}

int64_t sm_link_first_seen(int link) { return L(link)->first_seen_after_search; }

/* where a stub that the model did not expect was sent */
static void explain_stub(const row_t *r, int n, uint32_t stub) {
  link_t *l = L(n);
  for (int64_t j = 0; j < HIST; j++) {
    inst_t *e = &l->hist[j];
    if (e->present && e->stub == stub) {
      printf("[model]   link %d stub %08x was sent as seq %lld k %d, pin %lld ps; row %lld at %lld ps, aligned %d, "
             "model seq %lld\n",
             n, stub, (long long)e->seq, e->k, (long long)e->t_pin, (long long)r->w, (long long)r->t, r->a,
             (long long)(r->w - l->delta));
      return;
    }
  }
  printf("[model]   link %d stub %08x was never sent\n", n, stub);
}

/* The first row that a frame shows without a link in its slip window is the one in which the slip
   acts: its word is delivered errored, the link is masked from the next row and searches with a new
   run that starts no earlier than that row. The growth is taken from the last word that entered the
   delay line before the slip, because the row itself holds a word that entered a delay earlier. */
static void slip_seen(int n, row_t *r) {
  link_t *l = L(n);
  row_t *before = row_at(r->w - 1);
  inst_t *e = l->entry_known ? inst_by_seq(n, r->w - 1 - l->entry_c) : NULL;
  l->slip_open = 0;
  l->slip_row = r->w;
  l->slip_growth = 0.0;
  if (e && before->w == r->w - 1 && l->have_fifo_lat)
    l->slip_growth = (double)(before->t - e->t_pin) / CROSSING_PS - l->fifo_lat;
  /* with a total delay of 0 the errored word is the flagged one, whose stub is not specified */
  r->ok[n] = l->delay > 0 ? SM_OK_ERR_RCVD : SM_OK_ERR_ANY;
  r->res[n] = 0;
  m.stat[SM_STAT_ERRORED_WORDS]++;
  declare_out_of_sync(l, r);
  l->delay = -1;
  l->entry_known = 0;
  run_restart(n, 0, r->t, 1);
  for (int64_t c = r->w + 1; c <= m.w_last; c++) {
    row_t *x = row_at(c);
    if (x->w != c) continue;
    x->status[n] = SM_ST_MASKED;
    x->stub[n] = 0;
    x->ok[n] = SM_OK_MASKED;
    x->res[n] = 0;
    x->t_pin[n] = -1;
    x->skew[n] = -1;
  }
  if (m.verbose)
    printf("[model] link %d FIFO slip seen in row %lld, pin-to-delay-line time grown by %.2f crossings\n", n,
           (long long)r->w, l->slip_growth);
}

/* crossings from the pin edge of a row's word of the link to the start of the row, -1 unknown */
double sm_row_pin_lat(int64_t w, int link) {
  row_t *r = row_at(w);
  if (link < 0 || link >= SM_LINKS || r->w != w || !r->valid || r->t_pin[link] < 0) return -1.0;
  return (double)(r->t - r->t_pin[link]) / CROSSING_PS;
}

static int sm_frame_body(int64_t t_edge_ps, const uint32_t *frame);

int sm_frame(int64_t t_edge_ps, const uint32_t *frame) {
  if (sm_seu_relaxed()) return 0;
  fail_kind = 0;
  int f = sm_frame_body(t_edge_ps, frame);
  fail_kind = 2;
  return f;
}

static void learn_from_frame(int64_t t_edge_ps, const uint32_t *frame) {
  (void)t_edge_ps;
  uint64_t v = get_bits(frame, 0, 37);
  if (!((v >> 36) & 1)) return;
  int link = (int)((v >> 32) & 0xF);
  uint32_t stub = (uint32_t)v;
  int64_t w = m.w_last - 1;
  for (int64_t j = 0; j < HIST; j++) {
    inst_t *e = &L(link)->hist[j];
    uint32_t known;
    if (!e->present || ((sm_coord_slot_stub(w, link, e->stub, &known) ^ stub) & known)) continue;
    /* bx of row w, counted back from the current crossing */
    int bx_w = ((m.bx - 1) % m.orbit + m.orbit) % m.orbit;
    int ref_bx = ((bx_w - e->k) % m.orbit + m.orbit) % m.orbit;
    printf("[model] reference crossing taken from row %lld: link %d sent crossing %d, bx %d, so bx field %d "
           "(register says %u)\n",
           (long long)w, link, e->k, bx_w, ref_bx, (m.learn_ref >> 16) & 0xFFF);
    uint32_t ref = (m.learn_ref & 0xFFFu) | ((uint32_t)ref_bx << 16);
    m.learn = 0;
    m.learn_pending = 0;
    sm_align(m.w_last + 1, ref, m.learn_status, m.learn_masked, m.learn_lo, m.learn_hi);
    m.learn = 1;
    return;
  }
}

static int sm_frame_body(int64_t t_edge_ps, const uint32_t *frame) {
  int fails = 0;
  if (m.learn_pending) learn_from_frame(t_edge_ps, frame);
  int relaxed = m.w_last >= m.relax_from && m.w_last <= m.relax_to;
  /* find the row whose frame is due at this edge: the phase-1 cycle of the next crossing */
  int64_t w = -1;
  for (int64_t c = m.w_last; c >= m.w_last - 8 && c >= 1; c--) {
    row_t *nx = row_at(c);
    if (nx->w == c && nx->t <= t_edge_ps) {
      w = c - 1;
      if (nx->t != t_edge_ps && relaxed) return 0;
      if (nx->t != t_edge_ps) {
        m.frame_timing_errors++;
        if (m.frame_timing_errors <= 3)
          fails += failf("frame of row %lld presented %lld ps after the strobe edge of crossing %lld", (long long)w,
                         (long long)(t_edge_ps - nx->t), (long long)c);
        else
          m.failed++;
      }
      break;
    }
  }
  if (w < 0) return fails;
  if (m.last_frame_w >= 0 && w != m.last_frame_w + 1 && w > m.last_frame_w && !relaxed)
    fails += failf("frames for rows %lld to %lld missing", (long long)m.last_frame_w + 1, (long long)w - 1);
  if (w == m.last_frame_w && !relaxed) fails += failf("two frames for row %lld", (long long)w);
  m.last_frame_w = w;
  row_t *r = row_at(w);
  m.stat[SM_STAT_FRAMES]++;
  /* a row whose pattern playback timing is still open is checked against each timing left */
  if (smp_frame_owned(w)) return fails + smp_frame(w, frame);

  slot_t s[SM_SLOTS];
  int nvalid = 0, seen_zero = 0;
  int in_frame[SM_LINKS] = {0};
  for (int i = 0; i < SM_SLOTS; i++) {
    uint64_t v = get_bits(frame, 37 * i, 37);
    s[i].valid = (int)((v >> 36) & 1);
    s[i].link = (int)((v >> 32) & 0xF);
    s[i].stub = (uint32_t)(v & 0xFFFFFFFFu);
    s[i].q = slot_quality(s[i].stub);
    if (!s[i].valid) {
      if (v != 0) fails += failf("row %lld slot %d not valid but not zero", (long long)w, i);
      seen_zero = 1;
      continue;
    }
    if (seen_zero) fails += failf("row %lld slot %d valid after an empty slot", (long long)w, i);
    if ((s[i].stub >> 31) && !((s[i].stub >> 27) & 1))
      fails += failf("row %lld slot %d carries a stub with valid 0", (long long)w, i);
    if (in_frame[s[i].link]) fails += failf("row %lld link %d in two slots", (long long)w, s[i].link);
    in_frame[s[i].link] = 1;
    if (nvalid > 0 && !slot_before(s[nvalid - 1].q, s[nvalid - 1].link, s[i].q, s[i].link))
      fails += failf("row %lld slots %d and %d out of order", (long long)w, nvalid - 1, i);
    nvalid++;
  }
  if (!r->valid || r->w != w) return fails ? fails : (sm_pass(), 0);

  int cand[SM_LINKS] = {0};
  uint32_t qstub[SM_LINKS];
  int exact_all = 1;
  for (int n = 0; n < SM_LINKS; n++) {
    uint8_t ok = eff_ok(r, n);
    qstub[n] = r->stub[n];
    if (ok != SM_OK_EXACT) exact_all = 0;
    if (ok == SM_OK_EXACT && r->status[n] == SM_ST_VALID) cand[n] = 1;
  }
  for (int i = 0; i < nvalid; i++) {
    int l = s[i].link;
    uint8_t ok = eff_ok(r, l);
    if (ok & SM_OK_VALID_ANY) {
      qstub[l] = (uint32_t)s[i].q << 23;
    } else if ((ok & SM_OK_EXACT) && r->status[l] == SM_ST_VALID) {
      uint32_t known;
      uint32_t expect = sm_coord_slot_stub(w, l, r->stub[l], &known);
      if ((s[i].stub ^ expect) & known) {
        fails += failf("row %lld link %d stub %08x, model %08x", (long long)w, l, s[i].stub, expect);
        if (fail_printed[0] < 12) explain_stub(r, l, s[i].stub);
      }
    } else {
      fails += failf("row %lld link %d in slot %d but not valid in the model (status %d, outcomes %d)", (long long)w,
                     l, i, r->status[l], ok);
      if (fail_printed[0] < 12) explain_stub(r, l, s[i].stub);
    }
    cand[l] = 1;
  }
  int order[SM_SLOTS];
  int cnt = top4(cand, qstub, order);
  int same = cnt == nvalid;
  for (int i = 0; same && i < cnt; i++) same = order[i] == s[i].link;
  if (!same) {
    char buf[160];
    int p = snprintf(buf, sizeof buf, "row %lld frame links", (long long)w);
    for (int i = 0; i < nvalid; i++) p += snprintf(buf + p, sizeof buf - p, " %d", s[i].link);
    p += snprintf(buf + p, sizeof buf - p, ", model");
    for (int i = 0; i < cnt; i++) p += snprintf(buf + p, sizeof buf - p, " %d", order[i]);
    fails += failf("%s", buf);
  }

  /* links that may or may not be admitted are settled by the frame where it can tell */
  for (int n = 0; n < SM_LINKS; n++) {
    uint8_t ok = eff_ok(r, n);
    if (ok == SM_OK_EXACT || !(ok & SM_OK_EXACT) || (ok & SM_OK_VALID_ANY) || r->status[n] != SM_ST_VALID) continue;
    if (in_frame[n]) {
      r->res[n] = 1;
      m.stat[SM_STAT_RESOLVED]++;
      link_t *l = L(n);
      if ((l->state == SM_LS_SEARCH || l->state == SM_LS_RESTART || l->state == SM_LS_OUT_OF_RANGE) &&
          l->first_seen_after_search < 0 && !r->drain[n]) {
        int64_t d = -1;
        row_t probe = *r;
        predict_by_k(&probe, n, &d);
        l->first_seen_after_search = w;
        /* the link is admitted: rows from here on are exact */
        if (d >= 0) {
          l->state = SM_LS_ALIGNED;
          l->delta = d;
          l->consec = l->span = 0;
          l->bc0_orbit_valid = 0;
          m.stat[SM_STAT_READMIT]++;
          if (m.verbose) printf("[model] link %d seen admitted at row %lld\n", n, (long long)w);
          for (int64_t c = w + 1; c <= m.w_last; c++) {
            row_t *x = row_at(c);
            if (x->w == c && (x->ok[n] & SM_OK_EXACT)) x->res[n] = 1;
          }
        }
      }
    } else {
      int c2[SM_LINKS];
      memcpy(c2, cand, sizeof c2);
      c2[n] = 1;
      int o2[SM_SLOTS];
      int k2 = top4(c2, qstub, o2);
      for (int i = 0; i < k2; i++)
        if (o2[i] == n) {
          r->res[n] = 2;
          m.stat[SM_STAT_RESOLVED]++;
          if (L(n)->slip_open && L(n)->state == SM_LS_ALIGNED) slip_seen(n, r);
        }
    }
  }

  /* latency of every shown stub */
  for (int i = 0; i < nvalid; i++) {
    int l = s[i].link;
    if (eff_ok(r, l) != SM_OK_EXACT || r->t_pin[l] < 0 || r->skew[l] < 0) continue;
    double lat = (double)(t_edge_ps - r->t_pin[l]) / CROSSING_PS - r->skew[l];
    link_t *lk = L(l);
    if (lat < lk->lat_min) lk->lat_min = lat;
    if (lat > lk->lat_max) lk->lat_max = lat;
    lk->lat_count++;
  }
  if (exact_all) m.stat[SM_STAT_FRAMES_EXACT]++;
  if (!fails) sm_pass();
  return fails;
}

void sm_latency(int link, double *lat_min, double *lat_max, long *count) {
  link_t *l = L(link);
  *lat_min = l->lat_min;
  *lat_max = l->lat_max;
  *count = l->lat_count;
}

/* fragments */

/* The row of crossing w is written in crossing w + 1, so a row read with fewer than D rows counted is
   exactly a row of a crossing before the first row counted after the discontinuity. e_lo and e_hi
   bound the crossing in which that first row is written, so the row of crossing rw is stale when
   rw < e - 1. */
static int row_stale(int64_t rw) {
  if (m.e_lo != NEVER && rw < m.e_lo - 1) return 1;
  /* with no marker since the orbit change, its realign-all has not ended and the application is the
     last discontinuity */
  int64_t hi = m.e_hi;
  if (hi == NEVER && m.orbit_realign_t != NEVER && m.last_marker_t < m.orbit_realign_t) hi = m.e_lo;
  if (hi == NEVER || rw < hi - 1) return 2;
  return 0;
}

static int build_exact(const accept_t *a, uint32_t *out, int *exact) {
  *exact = 1;
  uint32_t err = 0, mask = 0;
  int count = 0, emitted = 0, truncated = 0, stale = 0, ring = 0;
  uint32_t body[SM_MAX_FRAGMENT];
  int nb = 0;
  for (int i = 0; i < a->nrows; i++) {
    int64_t rw = a->rows[i];
    row_t *r = row_at(rw);
    int st = a->row_stale[i];
    if (st == 2) *exact = 0;
    if (st == 1) stale = 1;
    uint32_t vp = 0, ep = 0;
    uint32_t words[SM_LINKS];
    int nw = 0;
    for (int n = 0; n < SM_LINKS; n++) {
      int status;
      uint32_t stub;
      if (st == 1) {
        status = SM_ST_ERRORED;
        stub = 0;
      } else {
        uint8_t ok = (r->w == rw && r->valid) ? eff_ok(r, n) : SM_OK_ALL;
        if (ok == SM_OK_MASKED) {
          status = SM_ST_MASKED;
          stub = 0;
        } else if (ok != SM_OK_EXACT) {
          *exact = 0;
          status = SM_ST_MASKED;
          stub = 0;
        } else {
          status = r->status[n];
          stub = r->stub[n];
        }
      }
      if (status == SM_ST_MASKED) mask |= 1u << n;
      if (status == SM_ST_ERRORED) err |= 1u << n;
      if (status == SM_ST_VALID || status == SM_ST_ERRORED) count++;

      /* the headers keep the word as written, the body sends it errored */
      if ((a->ring_error[i] >> n) & 1) {
        ring = 1;
        status = SM_ST_ERRORED;
      }
      if (status == SM_ST_VALID || status == SM_ST_ERRORED) {
        if (emitted < a->trunc) {
          emitted++;
          if (status == SM_ST_VALID)
            vp |= 1u << n;
          else
            ep |= 1u << n;
          words[nw++] = stub;
        } else {
          truncated = 1;
          vp |= 1u << n;
          ep |= 1u << n;
        }
      }
    }
    body[nb++] = (vp << 16) | ep;
    for (int j = 0; j < nw; j++) body[nb++] = words[j];
  }
  uint32_t restart = (uint32_t)a->rc << RESTART_SHIFT;
  uint32_t head_flags = (uint32_t)(count > a->trunc ? 1 : 0) | (uint32_t)(stale ? 0x10 : 0) | restart;
  uint32_t tail_flags =
      (uint32_t)(truncated ? 1 : 0) | (uint32_t)(stale ? 0x10 : 0) | (uint32_t)(ring ? 0x20 : 0) | restart;
  int len = 0;
  out[len++] = (0xAu << 28) | ((uint32_t)a->N << 24) | a->evt;
  out[len++] = (err << 16) | (uint32_t)(a->bx & 0xFFF);
  out[len++] = (mask << 16) | (head_flags << 8) | (uint32_t)(count & 0xFF);
  for (int j = 0; j < nb; j++) out[len++] = body[j];
  out[len] = (0xEu << 28) | (tail_flags << 20) | (uint32_t)(len + 2);
  len++;
  out[len] = sm_crc32_words(out, len);
  len++;
  return len;
}

static int build_lost(const accept_t *a, uint32_t evt, int rc, uint32_t *out) {
  uint32_t flags = FLAG_LOST | ((uint32_t)rc << RESTART_SHIFT);
  out[0] = (0xAu << 28) | ((uint32_t)a->N << 24) | evt;
  out[1] = 0xFFF;
  out[2] = flags << 8;
  out[3] = (0xEu << 28) | (flags << 20) | 5u;
  out[4] = sm_crc32_words(out, 4);
  return 5;
}

/* the same five-word form, with the descriptor-error flag instead of the lost flag */
static int build_descriptor_error(const accept_t *a, int rc, uint32_t *out) {
  uint32_t flags = FLAG_DESCRIPTOR | ((uint32_t)rc << RESTART_SHIFT);
  out[0] = (0xAu << 28) | ((uint32_t)a->N << 24) | a->evt;
  out[1] = 0xFFF;
  out[2] = flags << 8;
  out[3] = (0xEu << 28) | (flags << 20) | 5u;
  out[4] = sm_crc32_words(out, 4);
  return 5;
}

/* a fragment checked against the outcomes the model allows for each link word */
static int check_loose(const accept_t *a, const uint32_t *f, int n) {
  int fails = 0;
  int idx = 3;
  int emitted = 0, present = 0, any_drop = 0, any_stale = 0, ring = 0;
  int written_min = 0, written_max = 0;
  uint32_t err_cert = 0, err_poss = 0, mask_cert = 0, mask_poss = 0;
  for (int i = 0; i < a->nrows; i++) {
    int64_t rw = a->rows[i];
    row_t *r = row_at(rw);
    if (idx >= n - 2) return failf("evt %u: fragment ends inside row %d", a->evt, i);
    uint32_t cw = f[idx++];
    uint32_t vp = cw >> 16, ep = cw & 0xFFFF;
    int st = a->row_stale[i];
    /* stub words of this row */
    uint32_t stubs[SM_LINKS];
    int pairs[SM_LINKS];
    for (int l = 0; l < SM_LINKS; l++) {
      pairs[l] = (int)(((vp >> l) & 1) << 1 | ((ep >> l) & 1));
      stubs[l] = 0;
      if (pairs[l] == 2 || pairs[l] == 1) {
        if (idx >= n - 2) return failf("evt %u: fragment ends inside the stubs of row %d", a->evt, i);
        stubs[l] = f[idx++];
      }
    }
    if (st == 2) {
      int looks = 1;
      for (int l = 0; l < SM_LINKS; l++)
        if (!(pairs[l] == 1 || pairs[l] == 3) || stubs[l] != 0) looks = 0;
      st = looks ? 1 : 0;
    }
    if (st == 1) any_stale = 1;
    for (int l = 0; l < SM_LINKS; l++) {
      int pr = pairs[l];
      int ring_word = (a->ring_error[i] >> l) & 1;
      if (ring_word) ring = 1;
      if (pr && (!ring_word || st == 1)) {
        written_min++;
        written_max++;
      }
      if (pr) {
        present++;
        if (pr == 3) {
          any_drop = 1;
          if (emitted < a->trunc)
            fails += failf("evt %u row %d link %d dropped before the limit (%d of %d)", a->evt, i, l, emitted, a->trunc);
        } else {
          if (emitted >= a->trunc) fails += failf("evt %u row %d link %d: stub word past the limit", a->evt, i, l);
          emitted++;
        }
      }
      if (st == 1) {
        if (pr == 1 || pr == 3) {
          err_cert |= 1u << l;
          err_poss |= 1u << l;
          if (pr == 1 && stubs[l] != 0) fails += failf("evt %u row %d link %d stale but stub %08x", a->evt, i, l, stubs[l]);
        } else {
          fails += failf("evt %u row %d stale, link %d not errored (pair %d)", a->evt, i, l, pr);
        }
        continue;
      }
      uint8_t ok = (r->w == rw && r->valid) ? eff_ok(r, l) : SM_OK_ALL;
      int ex = ok & SM_OK_EXACT;
      int pst = r->status[l];
      uint32_t pstub = r->stub[l];
      int can_valid = (ex && pst == SM_ST_VALID) || (ok & SM_OK_VALID_ANY);
      int can_err = (ex && pst == SM_ST_ERRORED) || (ok & (SM_OK_ERR_RCVD | SM_OK_ERR_ANY));
      int can_mask = (ex && pst == SM_ST_MASKED) || (ok & SM_OK_MASKED);
      int can_empty = (ex && pst == SM_ST_EMPTY) || (ok & SM_OK_VALID_ANY);
      if (ring_word) {
        /* sent errored, summarized in the headers as written */
        uint32_t stored = pst == SM_ST_MASKED ? 0 : pstub;
        if (pr != 1 && pr != 3)
          fails += failf("evt %u row %d link %d: ring double error not sent errored (pair %d)", a->evt, i, l, pr);
        if (pr == 1 && ok == SM_OK_EXACT && stubs[l] != stored)
          fails += failf("evt %u row %d link %d: ring word %08x, stored %08x", a->evt, i, l, stubs[l], stored);
        if (can_valid || can_err) written_max++;
        if ((can_valid || can_err) && !can_mask && !can_empty) written_min++;
        if (can_err) err_poss |= 1u << l;
        if (can_err && !can_valid && !can_mask && !can_empty) err_cert |= 1u << l;
        if (can_mask) mask_poss |= 1u << l;
        if (can_mask && !can_valid && !can_err && !can_empty) mask_cert |= 1u << l;
        continue;
      }
      switch (pr) {
        case 0:
          if (!can_mask && !can_empty)
            fails += failf("evt %u row %d link %d absent, model status %d outcomes %d", a->evt, i, l, pst, ok);
          if (can_mask) mask_poss |= 1u << l;
          if (can_mask && !can_empty) mask_cert |= 1u << l;
          break;
        case 2: {
          int good = (ok & SM_OK_VALID_ANY) ? ((stubs[l] >> 27) & 1) : (ex && pst == SM_ST_VALID && stubs[l] == pstub);
          if (!good)
            fails += failf("evt %u row %d link %d valid %08x, model status %d stub %08x outcomes %d", a->evt, i, l,
                           stubs[l], pst, pstub, ok);
          break;
        }
        case 1: {
          int good = (ok & (SM_OK_ERR_ANY | SM_OK_VALID_ANY)) ||
                     (((ex && pst == SM_ST_ERRORED) || (ok & SM_OK_ERR_RCVD)) && stubs[l] == pstub);
          if (!good)
            fails += failf("evt %u row %d link %d errored %08x, model status %d stub %08x outcomes %d", a->evt, i, l,
                           stubs[l], pst, pstub, ok);
          err_cert |= 1u << l;
          err_poss |= 1u << l;
          break;
        }
        default:
          if (!can_valid && !can_err) fails += failf("evt %u row %d link %d dropped but absent in the model", a->evt, i, l);
          if (can_err) err_poss |= 1u << l;
          if (can_err && !can_valid) err_cert |= 1u << l;
          break;
      }
    }
  }
  if (idx != n - 2) fails += failf("evt %u: %d words between the last row and the trailer", a->evt, n - 2 - idx);
  uint32_t err = f[1] >> 16, mask = f[2] >> 16;
  int count = (int)(f[2] & 0xFF);
  uint32_t head_flags = (f[2] >> 8) & 0xFF, tail_flags = (f[n - 2] >> 20) & 0xFF;
  if ((err & err_cert) != err_cert || (err & ~err_poss))
    fails += failf("evt %u error summary %04x, must hold %04x and lie within %04x", a->evt, err, err_cert, err_poss);
  if ((mask & mask_cert) != mask_cert || (mask & ~mask_poss))
    fails += failf("evt %u link mask %04x, must hold %04x and lie within %04x", a->evt, mask, mask_cert, mask_poss);
  if (count < written_min || count > written_max) {
    if (written_min == written_max)
      fails += failf("evt %u stub count %d, crossing words show %d", a->evt, count, written_min);
    else
      fails += failf("evt %u stub count %d, rows as written hold %d to %d", a->evt, count, written_min, written_max);
  }
  uint32_t restart = (uint32_t)a->rc << RESTART_SHIFT;
  uint32_t head_exp = (uint32_t)(count > a->trunc ? 1 : 0) | (uint32_t)(any_stale ? 0x10 : 0) | restart;
  uint32_t tail_exp =
      (uint32_t)(any_drop ? 1 : 0) | (uint32_t)(any_stale ? 0x10 : 0) | (uint32_t)(ring ? 0x20 : 0) | restart;
  if (head_flags != head_exp) fails += failf("evt %u header flags %02x, expected %02x", a->evt, head_flags, head_exp);
  if (tail_flags != tail_exp) fails += failf("evt %u trailer flags %02x, expected %02x", a->evt, tail_flags, tail_exp);
  if (any_drop && emitted != a->trunc) fails += failf("evt %u truncated after %d words, limit %d", a->evt, emitted, a->trunc);
  return fails;
}

/* an outcome not allowed, with the credits and run entries known */
static int run_fail(const accept_t *a, int outcomes, int lost, uint32_t got) {
  int64_t T = a->T;
  char allowed[96] = "";
  if (outcomes & OUT_WINDOW) strcat(allowed, " window");
  if (outcomes & OUT_LOST_NEW) snprintf(allowed + strlen(allowed), 40, " lost as evt %u", a->evt);
  if (outcomes & OUT_LOST_RUN) snprintf(allowed + strlen(allowed), 40, " lost in the run as evt %u", m.run_next);
  return failf("accept of crossing %lld (evt %u) seen as %s evt %u, allowed:%s (credits free %d to %d, run entries %d to "
               "%d, run %s)",
               (long long)T, a->evt, lost ? "lost" : "window", got, allowed, credits_min(T), credits_max(T),
               entries_min(T), entries_max(T), m.run_open ? "open" : "closed");
}

/* A fragment the model cannot place in the run rules, so the next accept is taken as seen. Its
   return is known from done_lo to done_hi, or not at all when done_hi is NEVER. */
static void run_skip(const accept_t *a, int64_t done_lo, int64_t done_hi) {
  held_t h;
  h.end_lo = h.end_hi = a->T;
  h.ret_lo = done_lo;
  h.ret_hi = done_hi;
  h.tag = 0;
  held_add(m.windows, &m.nwindows, h);
  m.run_unknown = 1;
  m.run_open = 0;
  m.last_rc = a->rc;
  run_judged(a->T);
}

static void dump_words(const char *tag, const uint32_t *f, int n) {
  if (m.verbose < 0) return;
  printf("[model] %s (%d words):", tag, n);
  for (int i = 0; i < n && i < 48; i++) printf(" %08x", f[i]);
  printf("%s\n", n > 48 ? " ..." : "");
}

static int pattern_settle(const accept_t *a, const uint32_t *f, int n);

static int ring_expected(const accept_t *a) {
  for (int i = 0; i < a->nrows; i++)
    if (a->ring_error[i]) return 1;
  return 0;
}

/* a fragment not placed in the run rules: a deferred accept only has its return placed */
static void judge_skip(const accept_t *a, const deferred_t *d, int64_t done) {
  if (d)
    held_settle(d->index + 1, done, done);
  else
    run_skip(a, done, done);
}

/* the fragment of accept a, whose last word was accepted in crossing done; d is set when the accept
   was judged before */
static int check_fragment(const accept_t *a, const deferred_t *d, const uint32_t *f, int n, int64_t done) {
  int fails = 0;
  m.stat[SM_STAT_FRAGMENTS]++;

  /* form */
  if (n < 5) {
    judge_skip(a, d, done);
    return failf("evt %u: fragment of %d words", a->evt, n);
  }
  if ((f[0] >> 28) != 0xA) fails += failf("evt %u: header tag %x", a->evt, f[0] >> 28);
  if ((f[n - 2] >> 28) != 0xE) fails += failf("evt %u: trailer tag %x", a->evt, f[n - 2] >> 28);
  if ((int)(f[n - 2] & 0xFFF) != n) fails += failf("evt %u: word count %u, %d words sent", a->evt, f[n - 2] & 0xFFF, n);
  uint32_t crc = sm_crc32_words(f, n - 1);
  if (crc != f[n - 1]) fails += failf("evt %u: CRC %08x, zlib gives %08x", a->evt, f[n - 1], crc);
  if (sm_seu_relaxed()) {
    judge_skip(a, d, done);
    sm_seu_relaxed_fragment(a->evt, f, n);
    if (!fails) sm_pass();
    return fails;
  }
  uint32_t head_flags = (f[2] >> 8) & 0xFF, tail_flags = (f[n - 2] >> 20) & 0xFF;
  if ((head_flags ^ tail_flags) & ~(uint32_t)FLAGS_TRAILER_OWN)
    fails += failf("evt %u: header flags %02x, trailer flags %02x", a->evt, head_flags, tail_flags);
  if (head_flags & FLAG_RING) fails += failf("evt %u: ring-error flag in header 2", a->evt);
  if (!(tail_flags & FLAG_RING) != !ring_expected(a))
    fails += failf("evt %u: ring-error flag %d in trailer 0, model %d", a->evt, (tail_flags >> 5) & 1, ring_expected(a));
  if (a->descriptor_error) {
    judge_skip(a, d, done);
    uint32_t exp[5];
    build_descriptor_error(a, m.last_rc, exp);
    m.last_rc = (int)((f[2] >> 14) & 3);
    if (n != 5 || memcmp(exp, f, sizeof exp) != 0) {
      fails += failf("evt %u: fragment of a descriptor lost in both copies differs", a->evt);
      dump_words("observed", f, n);
      dump_words("expected", exp, 5);
    }
    if (!fails) sm_pass();
    return fails;
  }
  if (f[1] & 0xF000) fails += failf("evt %u: header 1 bits 15:12 set", a->evt);
  if (f[n - 2] & 0xFF000) fails += failf("evt %u: trailer bits 19:12 set", a->evt);
  if (!(head_flags & FLAG_LOST) && (f[0] & 0xFFFFFF) != a->evt)
    fails += failf("fragment evt %u, expected %u", f[0] & 0xFFFFFF, a->evt);
  if ((int)((f[0] >> 24) & 0xF) != a->N) fails += failf("evt %u: N %u, expected %d", a->evt, (f[0] >> 24) & 0xF, a->N);
  if (!a->closed) fails += failf("evt %u: fragment complete before its window closed", a->evt);
  uint32_t flags = head_flags;
  if ((head_flags | tail_flags) & (FLAG_DESCRIPTOR | FLAG_MISMATCH))
    fails += failf("evt %u: flags %02x %02x (descriptor or mismatch)", a->evt, head_flags, tail_flags);

  /* window or lost event, against the credits and runs */
  int64_t first_reset, last_reset;
  int outcomes = d ? d->seen : run_outcomes(a, &first_reset, &last_reset);
  int seen = OUT_WINDOW;
  uint32_t evt = a->evt;
  int rc = a->rc;
  if (d) {
    uint32_t got = f[0] & 0xFFFFFF;
    int lost = (flags & FLAG_LOST) != 0;
    seen = d->seen;
    evt = d->evt;
    rc = d->rc;
    if (lost != (seen != OUT_WINDOW) || (lost && got != evt))
      fails += failf("accept of crossing %lld (evt %u) seen as %s evt %u, judged at its turn as %s evt %u", (long long)a->T,
                     a->evt, lost ? "lost" : "window", got, seen == OUT_WINDOW ? "window" : "lost", evt);
    held_settle(d->index + 1, done, done);
  } else if (flags & FLAG_LOST) {
    uint32_t got = f[0] & 0xFFFFFF;
    if ((outcomes & OUT_LOST_RUN) && got == m.run_next) {
      seen = OUT_LOST_RUN;
      evt = got;
      if (credits_min(a->T) >= 1) m.stat[SM_STAT_RUN_JOINED]++;
      if (got != a->evt) m.stat[SM_STAT_RUN_CARRIED]++;
    } else if ((outcomes & OUT_LOST_NEW) && got == a->evt) {
      seen = OUT_LOST_NEW;
    } else {
      seen = m.run_open && !(outcomes & OUT_LOST_NEW) ? OUT_LOST_RUN : OUT_LOST_NEW;
      evt = got;
      fails += run_fail(a, outcomes, 1, got);
    }
  } else if (!(outcomes & OUT_WINDOW)) {
    fails += run_fail(a, outcomes, 0, f[0] & 0xFFFFFF);
  }
  if (!d) {
    m.stat[(outcomes & (outcomes - 1)) ? SM_STAT_RUN_OPEN : SM_STAT_RUN_EXACT]++;
    rc = seen == OUT_LOST_RUN ? m.run_rc : a->rc;
    run_commit(a, seen, evt, first_reset, last_reset, done, done);
  }

  /* restart count, the run's first for a lost event joining a run */
  m.stat[SM_STAT_RESTART_FLAGS]++;
  if ((int)((head_flags & FLAGS_RESTART) >> RESTART_SHIFT) != rc)
    fails += failf("evt %u: restart count %u in header 2, expected %d", a->evt, (head_flags & FLAGS_RESTART) >> RESTART_SHIFT,
                   rc);

  if (flags & FLAG_LOST) {
    m.stat[SM_STAT_LOST]++;
    uint32_t exp[8];
    build_lost(a, evt, rc, exp);
    if (n != 5 || memcmp(exp, f, sizeof(uint32_t) * 5) != 0) {
      fails += failf("evt %u lost-event fragment differs", a->evt);
      dump_words("lost observed", f, n);
      dump_words("lost expected", exp, 5);
    }
  } else {
    if (a->bx < 0) {
      /* crossing counter unknown */
    } else if ((int)(f[1] & 0xFFF) != a->bx) {
      fails += failf("evt %u: crossing counter %u, expected %d", a->evt, f[1] & 0xFFF, a->bx);
    }
    uint32_t exp[SM_MAX_FRAGMENT + 8];
    int exact = 0;
    int pattern_open = pattern_settle(a, f, n);
    int ne = build_exact(a, exp, &exact);
    if (a->bx < 0) exact = 0;
    if (tail_flags & FLAG_TRUNCATED) m.stat[SM_STAT_TRUNCATED]++;
    int cnt = (int)(f[2] & 0xFF);
    if (cnt == a->trunc - 1) m.stat[SM_STAT_TRUNC_BELOW]++;
    if (cnt == a->trunc) m.stat[SM_STAT_TRUNC_AT]++;
    if (cnt == a->trunc + 1) m.stat[SM_STAT_TRUNC_ABOVE]++;
    if (flags & 0x10) m.stat[SM_STAT_STALE]++;
    if (pattern_open) {
      /* already matched against every playback timing still open */
    } else if (exact) {
      m.stat[SM_STAT_FRAGMENTS_EXACT]++;
      if (ne != n || memcmp(exp, f, sizeof(uint32_t) * (size_t)n) != 0) {
        fails += failf("evt %u (accept crossing %lld): fragment differs from the model", a->evt, (long long)a->T);
        if (fail_printed[1] < 12) {
          dump_words("observed", f, n);
          dump_words("expected", exp, ne);
        }
      }
    } else {
      int lf = check_loose(a, f, n);
      if (lf && fail_printed[1] < 12) dump_words("observed", f, n);
      fails += lf;
    }
  }
  if (!fails) sm_pass();
  return fails;
}


/* outputs */

static port_t *P(int port) { return &m.ports[port]; }

static void output_counter_clear(int port, int sent, int dropped, int64_t w) {
  port_t *o = P(port);
  if (sent) o->counter_sent = 0;
  if (dropped) o->counter_dropped = 0;
  o->counter_hold = w;
}

static void outputs_reset(int64_t w) {
  for (int p = 0; p < SM_PORTS; p++) {
    port_t *o = P(p);
    long fragments = o->fragments, dropped = o->dropped, words = o->words, flushes = o->flushes;
    memset(o, 0, offsetof(port_t, daq));
    o->daq_head = o->daq_tail = 0;
    o->fragments = fragments;
    o->dropped = dropped;
    o->words = words;
    o->flushes = flushes;
    o->flush_at = -1;
    o->counter_hold = w;
  }
  m.out_enable = 1;
  P(0)->may_hold = 1;
  m.dropped_since_reset = 0;
  m.merge_last = -1;
  m.merge_rc = 0;
}

static void output_enable_write(uint32_t value, int64_t w) {
  (void)w;
  m.out_enable = (int)(value & 3);
  for (int p = 0; p < SM_PORTS; p++) {
    if (!((m.out_enable >> p) & 1)) continue;
    P(p)->may_hold = 1;
    /* a flush not yet acted is dropped when its output is enabled again */
    P(p)->flush_at = -1;
  }
}

static void output_flush_command(int port, int64_t w) {
  port_t *o = P(port);
  if ((m.out_enable >> port) & 1) return;
  if (o->flush_at < 0) o->flush_at = w;
}

static int resolve(void);

/* the flush takes the fragment in progress with it and marks its place in the output's sequence */
static void flush_acted(int port, int64_t lo, int64_t hi) {
  port_t *o = P(port);
  o->flush_at = -1;
  o->frag_len = 0;
  o->frag_overrun = 0;
  o->may_hold = 0;
  o->flushes++;
  if (o->tail - o->head >= PORT_QUEUE) {
    sm_fail("model output queue full");
    return;
  }
  qent_t *e = &o->q[o->tail++ % PORT_QUEUE];
  e->kind = Q_FLUSH;
  e->n = 0;
  e->flush_lo = lo;
  e->flush_hi = hi;
}

int sm_output_flushed(int port, int64_t w) {
  if (port < 0 || port >= SM_PORTS) return 0;
  if (P(port)->flush_at < 0 || w < P(port)->flush_at)
    return failf("output %d: valid fell without a handshake in crossing %lld with no flush pending", port, (long long)w);
  flush_acted(port, w, w);
  return resolve();
}

int sm_output_flush_pending(int port) { return port >= 0 && port < SM_PORTS && P(port)->flush_at >= 0; }

static void outputs_crossing(int64_t w) {
  for (int p = 0; p < SM_PORTS; p++)
    if (P(p)->flush_at >= 0 && w >= P(p)->flush_at + FLUSH_WAIT) {
      flush_acted(p, P(p)->flush_at, w);
      resolve();
    }
}

/* the next fragment an output can give: its head, or the first after a flush at its head */
static qent_t *port_next(int port, qent_t **flush) {
  port_t *o = P(port);
  *flush = NULL;
  for (int64_t i = o->head; i < o->tail; i++) {
    qent_t *e = &o->q[i % PORT_QUEUE];
    if (e->kind == Q_FRAGMENT) return e;
    if (!*flush) *flush = e;
  }
  return NULL;
}

/* an output that holds nothing and takes no new fragment */
static int port_quiet(int port) {
  const port_t *o = P(port);
  return !o->may_hold && o->frag_len == 0 && o->flush_at < 0;
}

static int port_empty(int port) { return P(port)->head >= P(port)->tail; }

static int64_t port_deferred(int port) { return P(port)->held_tail - P(port)->held_head; }

/* whether a fragment can be the one of accept a, taken in accept order */
static int fragment_is(const accept_t *a, const qent_t *e, int in_order) {
  const uint32_t *f = e->w;
  if (e->overrun || e->n < 5 || (f[0] >> 28) != 0xA || (int)((f[0] >> 24) & 0xF) != a->N) return 0;
  uint32_t evt = f[0] & 0xFFFFFF, flags = (f[2] >> 8) & 0xFF;
  int rc = (int)((flags & FLAGS_RESTART) >> RESTART_SHIFT);
  int bx = (int)(f[1] & 0xFFF);
  if (flags & FLAG_DESCRIPTOR) return evt == a->evt;
  if (flags & FLAG_LOST) {
    if (bx != 0xFFF) return 0;
    if (evt == a->evt && rc == a->rc) return 1;
    return in_order && (m.run_open || m.run_unknown) && evt == m.run_next && rc == m.run_rc;
  }
  return evt == a->evt && rc == a->rc && (a->bx < 0 || bx == a->bx);
}

static int later_accept_is(const qent_t *e) {
  for (int64_t i = m.acc_head + 1; i < m.acc_tail && i <= m.acc_head + LOOKAHEAD; i++)
    if (fragment_is(&m.acc[i % ACCEPTS], e, 0)) return 1;
  return 0;
}

/* key of the merge rule, ((count - E) mod 4, event counter) */
static int64_t merge_key(int rc, uint32_t evt, int e) { return ((int64_t)((rc - e) & 3) << 24) | evt; }

/* The DAQ's merge of the two received streams by the specification's rule, against the accept order
   the model settled. With one stream empty the DAQ waits, unless the other output has nothing more
   on its way, which it would learn from OUTPUT_STATUS. */
static int merge_step(void) {
  int fails = 0;
  for (;;) {
    port_t *o0 = P(0), *o1 = P(1);
    daq_t *h0 = o0->daq_head < o0->daq_tail ? &o0->daq[o0->daq_head % MERGE_QUEUE] : NULL;
    daq_t *h1 = o1->daq_head < o1->daq_tail ? &o1->daq[o1->daq_head % MERGE_QUEUE] : NULL;
    int take;
    if (h0 && h1) {
      int64_t k0 = merge_key(h0->rc, h0->evt, m.merge_rc), k1 = merge_key(h1->rc, h1->evt, m.merge_rc);
      int rule = k0 <= k1 ? 0 : 1;
      take = h0->seq <= h1->seq ? 0 : 1;
      m.stat[SM_STAT_MERGE_RULE]++;
      if (rule != take) {
        m.stat[SM_STAT_MERGE_WRONG]++;
        fails += failf("merge rule passes evt %u (count %d) of output %d before evt %u (count %d) of output %d, "
                       "against accept order",
                       rule ? h1->evt : h0->evt, rule ? h1->rc : h0->rc, rule, rule ? h0->evt : h1->evt,
                       rule ? h0->rc : h1->rc, 1 - rule);
      }
    } else if (h0 || h1) {
      take = h0 ? 0 : 1;
      int other = 1 - take;
      const daq_t *h = take ? h1 : h0;
      port_t *o = P(other);
      if (o->frag_len > 0 || !port_empty(other)) break;
      if (port_deferred(other) && o->held[o->held_head % DEFERRED].index < h->seq) break;
      m.stat[SM_STAT_MERGE_STATUS]++;
    } else {
      break;
    }
    daq_t *h = take ? h1 : h0;
    if (h->seq < m.merge_last)
      fails += failf("merge: the fragment of accept %lld at the head of output %d, after accept %lld passed on",
                     (long long)h->seq, take, (long long)m.merge_last);
    m.merge_rc = h->rc;
    m.merge_last = h->seq;
    P(take)->daq_head++;
  }
  return fails;
}

static void merge_push(int port, const qent_t *e, int64_t index) {
  port_t *o = P(port);
  if (o->daq_tail - o->daq_head >= MERGE_QUEUE) {
    sm_fail("model queue of the merge full");
    return;
  }
  daq_t *d = &o->daq[o->daq_tail++ % MERGE_QUEUE];
  d->seq = index;
  d->evt = e->n >= 3 ? e->w[0] & 0xFFFFFF : 0;
  d->rc = e->n >= 3 ? (int)((e->w[2] >> 14) & 3) : 0;
}

static void take_fragment(int port, qent_t *e) {
  port_t *o = P(port);
  while (&o->q[o->head % PORT_QUEUE] != e) o->head++;
  int64_t index = m.acc_head++;
  accept_t *a = &m.acc[index % ACCEPTS];
  fail_kind = 1;
  if (e->overrun) {
    failf("evt %u: fragment longer than %d words", a->evt, SM_MAX_FRAGMENT);
    run_skip(a, e->done, e->done);
  } else {
    check_fragment(a, NULL, e->w, e->n, e->done);
  }
  fail_kind = 2;
  merge_push(port, e, index);
  o->head++;
}

/* The head accept's fragment is held by the other output while this one shows a later fragment. It is
   judged at its turn, with its return still to be seen, so that the outputs' later fragments are
   judged as they arrive however long the other output holds it. Only an accept with a single outcome
   allowed is taken this way. */
static int defer(int port) {
  const accept_t *a = &m.acc[m.acc_head % ACCEPTS];
  port_t *o = P(port);
  if (!a->closed || a->descriptor_error || sm_seu_relaxed() || port_deferred(port) >= DEFERRED) return 0;
  int64_t first_reset, last_reset;
  int outcomes = run_outcomes(a, &first_reset, &last_reset);
  if (!outcomes || (outcomes & (outcomes - 1))) return 0;
  deferred_t *d = &o->held[o->held_tail++ % DEFERRED];
  d->a = *a;
  d->index = m.acc_head++;
  d->seen = outcomes;
  d->evt = outcomes == OUT_LOST_RUN ? m.run_next : a->evt;
  d->rc = outcomes == OUT_LOST_RUN ? m.run_rc : a->rc;
  m.stat[SM_STAT_RUN_EXACT]++;
  if (outcomes == OUT_LOST_RUN) {
    if (credits_min(a->T) >= 1) m.stat[SM_STAT_RUN_JOINED]++;
    if (d->evt != a->evt) m.stat[SM_STAT_RUN_CARRIED]++;
  }
  m.commit_tag = d->index + 1;
  run_commit(a, outcomes, d->evt, first_reset, last_reset, m.w_last, NEVER);
  m.commit_tag = 0;
  return 1;
}

static void drop_deferred(int port, const deferred_t *d, const qent_t *flush) {
  port_t *o = P(port);
  o->dropped++;
  m.dropped_since_reset++;
  m.stat[SM_STAT_DROPPED]++;
  if (flush->flush_hi > o->counter_hold) o->counter_dropped++;
  held_settle(d->index + 1, flush->flush_lo, flush->flush_hi);
}

/* An output with deferred accepts gives their fragments first, in accept order, and a flush before
   them drops them all. */
static int deferred_step(void) {
  for (int p = 0; p < SM_PORTS; p++) {
    port_t *o = P(p);
    if (!port_deferred(p) || port_empty(p)) continue;
    qent_t *e = &o->q[o->head % PORT_QUEUE];
    if (e->kind == Q_FLUSH) {
      while (port_deferred(p)) drop_deferred(p, &o->held[o->held_head++ % DEFERRED], e);
      return 1;
    }
    deferred_t *d = &o->held[o->held_head % DEFERRED];
    fail_kind = 1;
    if (e->overrun) {
      failf("evt %u: fragment longer than %d words", d->a.evt, SM_MAX_FRAGMENT);
      held_settle(d->index + 1, e->done, e->done);
    } else {
      check_fragment(&d->a, d, e->w, e->n, e->done);
    }
    fail_kind = 2;
    merge_push(p, e, d->index);
    o->held_head++;
    o->head++;
    return 1;
  }
  return 0;
}

/* deferred accepts whose fragments never came */
static void deferred_missing(void) {
  for (int p = 0; p < SM_PORTS; p++) {
    port_t *o = P(p);
    while (port_deferred(p)) {
      const deferred_t *d = &o->held[o->held_head++ % DEFERRED];
      m.stat[SM_STAT_MISSING]++;
      failf("accept of crossing %lld (evt %u, count %d): no fragment on output %d, which held it", (long long)d->a.T,
            d->a.evt, d->a.rc, p);
    }
  }
}

/* an accept whose fragment a flush dropped, returned in the crossing the flush acted in */
static void take_dropped(int port, const qent_t *flush) {
  accept_t *a = &m.acc[m.acc_head++ % ACCEPTS];
  port_t *o = P(port);
  o->dropped++;
  m.dropped_since_reset++;
  m.stat[SM_STAT_DROPPED]++;
  if (flush->flush_hi > o->counter_hold) o->counter_dropped++;
  int64_t first_reset, last_reset;
  int outcomes = run_outcomes(a, &first_reset, &last_reset);
  if (outcomes == OUT_WINDOW || outcomes == OUT_LOST_NEW)
    run_commit(a, outcomes, a->evt, first_reset, last_reset, flush->flush_lo, flush->flush_hi);
  else if (outcomes == OUT_LOST_RUN)
    run_commit(a, outcomes, m.run_next, first_reset, last_reset, flush->flush_lo, flush->flush_hi);
  else
    run_skip(a, flush->flush_lo, flush->flush_hi);
}

/* an accept with no fragment on either output and no flush to account for it */
static void take_missing(void) {
  accept_t *a = &m.acc[m.acc_head++ % ACCEPTS];
  m.stat[SM_STAT_MISSING]++;
  failf("accept of crossing %lld (evt %u, count %d): no fragment on either output", (long long)a->T, a->evt, a->rc);
  run_skip(a, a->T + SM_K + a->N - 1, NEVER);
}

/* Accepts are settled in their order. The fragment of the next accept is at the head of one output,
   or behind a flush at its head. Each output keeps accept order, so an accept is dropped by a flush
   once both outputs show later fragments, or hold nothing more. */
static int resolve(void) {
  int before = m.failed;
  held_refresh();
  for (;;) {
    if (deferred_step()) continue;
    qent_t *flush[SM_PORTS], *e[SM_PORTS];
    for (int p = 0; p < SM_PORTS; p++) e[p] = port_next(p, &flush[p]);
    if (m.acc_head >= m.acc_tail) {
      int any = 0;
      for (int p = 0; p < SM_PORTS; p++)
        if (e[p]) {
          any = 1;
          fail_kind = 1;
          m.stat[SM_STAT_FRAGMENTS]++;
          failf("output %d: fragment with no accept outstanding (evt %u)", p, e[p]->n ? e[p]->w[0] & 0xFFFFFF : 0);
          fail_kind = 2;
          merge_push(p, e[p], m.acc_head);
          while (&P(p)->q[P(p)->head % PORT_QUEUE] != e[p]) P(p)->head++;
          P(p)->head++;
        }
      if (!any) break;
      continue;
    }
    const accept_t *a = &m.acc[m.acc_head % ACCEPTS];
    /* A fragment starts only once its window has closed, so a flush drops no accept whose window
       closed after it acted, nor any later one. */
    int retired = 0;
    for (int p = 0; p < SM_PORTS; p++)
      if (flush[p] && a->T + SM_K + a->N - 1 > flush[p]->flush_hi) {
        P(p)->head++;
        retired = 1;
      }
    if (retired) continue;
    int pick = -1;
    for (int p = 0; p < SM_PORTS && pick < 0; p++)
      if (e[p] && fragment_is(a, e[p], 1)) pick = p;
    if (pick < 0) {
      /* an output alone in use gives every fragment in accept order */
      for (int p = 0; p < SM_PORTS && pick < 0; p++)
        if (e[p] && !flush[p] && port_empty(1 - p) && port_quiet(1 - p)) pick = p;
    }
    if (pick < 0) {
      int blocked = 1;
      for (int p = 0; p < SM_PORTS; p++) blocked &= e[p] != NULL || port_quiet(p);
      if (!blocked) {
        int held_by = -1;
        for (int p = 0; p < SM_PORTS; p++)
          if (e[p] && !flush[p] && !e[1 - p] && !flush[1 - p] && !port_quiet(1 - p) && later_accept_is(e[p]))
            held_by = 1 - p;
        if (held_by >= 0 && defer(held_by)) continue;
        break;
      }
      if (flush[0] || flush[1]) {
        int p = !flush[0] ? 1 : !flush[1] ? 0 : flush[0]->flush_hi <= flush[1]->flush_hi ? 0 : 1;
        take_dropped(p, flush[p]);
        continue;
      }
      if (!e[0] && !e[1]) {
        take_missing();
        continue;
      }
      if (e[0] && e[1]) {
        int later0 = later_accept_is(e[0]), later1 = later_accept_is(e[1]);
        if (later0 && later1) {
          take_missing();
          continue;
        }
        if (later0 != later1) {
          pick = later0 ? 1 : 0;
        } else {
          uint32_t evt0 = e[0]->w[0] & 0xFFFFFF, evt1 = e[1]->w[0] & 0xFFFFFF;
          int rc0 = (int)((e[0]->w[2] >> 14) & 3), rc1 = (int)((e[1]->w[2] >> 14) & 3);
          pick = merge_key(rc0, evt0, m.last_rc) <= merge_key(rc1, evt1, m.last_rc) ? 0 : 1;
        }
      } else {
        pick = e[0] ? 0 : 1;
      }
    }
    take_fragment(pick, e[pick]);
  }
  merge_step();
  return m.failed - before;
}

void sm_axis_present_port(int port, int last) {
  (void)port;
  (void)last;
}

void sm_axis_present(int last) { sm_axis_present_port(0, last); }

int sm_axis_word_port(int port, uint32_t data, int last, int64_t t_ps) {
  (void)t_ps;
  if (port < 0 || port >= SM_PORTS) return failf("word on output %d", port);
  port_t *o = P(port);
  data = sm_seu_output_word(port, o->words, data, last);
  m.stat[SM_STAT_WORDS_OUT]++;
  o->words++;
  if (o->frag_len < FRAGMENT_WORDS)
    o->frag[o->frag_len++] = data;
  else
    o->frag_overrun = 1;
  if (!last) return 0;
  if (o->tail - o->head >= PORT_QUEUE) {
    o->frag_len = 0;
    o->frag_overrun = 0;
    return failf("model queue of output %d full", port);
  }
  qent_t *e = &o->q[o->tail++ % PORT_QUEUE];
  e->kind = Q_FRAGMENT;
  e->n = o->frag_len;
  e->overrun = o->frag_overrun;
  e->done = m.w_last;
  memcpy(e->w, o->frag, sizeof(uint32_t) * (size_t)o->frag_len);
  o->frag_len = 0;
  o->frag_overrun = 0;
  o->fragments++;
  if (m.w_last > o->counter_hold) o->counter_sent++;
  m.completed_since_reset++;
  return resolve();
}

int sm_axis_word(uint32_t data, int last, int64_t t_ps) { return sm_axis_word_port(0, data, last, t_ps); }

void sm_axis_abort(void) {
  for (int p = 0; p < SM_PORTS; p++) {
    P(p)->frag_len = 0;
    P(p)->frag_overrun = 0;
  }
}

int sm_outputs_idle(void) {
  int before = m.failed;
  for (int p = 0; p < SM_PORTS; p++) {
    if (P(p)->frag_len > 0) failf("output %d idle inside a fragment of %d words", p, P(p)->frag_len);
    P(p)->frag_len = 0;
    P(p)->may_hold = 0;
  }
  resolve();
  deferred_missing();
  for (int p = 0; p < SM_PORTS; p++) P(p)->may_hold = (m.out_enable >> p) & 1;
  return m.failed - before;
}

long sm_output_stat(int port, int which) {
  if (port < 0 || port >= SM_PORTS) return 0;
  const port_t *o = P(port);
  switch (which) {
    case SM_OUT_FRAGMENTS:
      return o->fragments;
    case SM_OUT_DROPPED:
      return o->dropped;
    case SM_OUT_WORDS:
      return o->words;
    case SM_OUT_FLUSHES:
      return o->flushes;
    case SM_OUT_COUNTER_SENT:
      return o->counter_sent;
    case SM_OUT_COUNTER_DROPPED:
      return o->counter_dropped;
    default:
      return 0;
  }
}

int sm_output_check_counters(int port, uint32_t sent, uint32_t dropped) {
  if (port < 0 || port >= SM_PORTS) return 0;
  const port_t *o = P(port);
  uint32_t exp_sent = o->counter_sent > (long)COUNTER_MAX ? COUNTER_MAX : (uint32_t)o->counter_sent;
  uint32_t exp_dropped = o->counter_dropped > (long)COUNTER_MAX ? COUNTER_MAX : (uint32_t)o->counter_dropped;
  int fails = 0;
  fail_kind = 2;
  if (sent != exp_sent) fails += failf("output %d fragment counter %u, model %u", port, sent, exp_sent);
  if (dropped != exp_dropped) fails += failf("output %d dropped counter %u, model %u", port, dropped, exp_dropped);
  if (!fails) sm_pass();
  return fails;
}

int sm_outputs_account(void) {
  long received = m.stat[SM_STAT_FRAGMENTS], dropped = m.stat[SM_STAT_DROPPED], missing = m.stat[SM_STAT_MISSING];
  long cleared = m.stat[SM_STAT_RESET_CLEARED], pending = (long)(m.acc_tail - m.acc_head + port_deferred(0) + port_deferred(1));
  long accepts = m.stat[SM_STAT_ACCEPTS];
  printf("[model] accepts %ld: fragments received %ld, dropped by flushes %ld, missing %ld, cleared by core resets %ld, "
         "pending %ld\n",
         accepts, received, dropped, missing, cleared, pending);
  fail_kind = 2;
  if (received + dropped + missing + cleared + pending != accepts || missing)
    return failf("%ld accepts, but %ld fragments received, %ld dropped, %ld missing, %ld cleared and %ld pending", accepts,
                 received, dropped, missing, cleared, pending);
  sm_pass();
  return 0;
}

int sm_output_enable(void) { return m.out_enable; }
int sm_restart_count(void) { return m.restarts; }

int sm_throttle(int64_t w, int throttle) {
  (void)w;
  if (throttle) m.stat[SM_STAT_THROTTLE_CROSSINGS]++;
  if (sm_seu_relaxed()) return 0;
  int64_t out = m.accepts_since_reset - m.completed_since_reset - m.dropped_since_reset;
  if (throttle && out < m.thr_low) {
    m.thr_run++;
    if (m.thr_run == 8) return failf("throttle high with %lld fragments outstanding, low mark %d", (long long)out, m.thr_low);
  } else {
    m.thr_run = 0;
  }
  return 0;
}

/* the accepts still to come from acc_head on, then the deferred ones of each output */
static accept_t *accept_or_deferred(int64_t i) {
  if (i < m.acc_tail) return &m.acc[i % ACCEPTS];
  i -= m.acc_tail;
  if (i < port_deferred(0)) return &P(0)->held[(P(0)->held_head + i) % DEFERRED].a;
  i -= port_deferred(0);
  return &P(1)->held[(P(1)->held_head + i) % DEFERRED].a;
}

/* a ring word read with a double error: every fragment still to come whose window holds the row */
int sm_ring_error(int64_t w, int link) {
  /* link -1 only counts the windows */
  if (link < -1 || link >= SM_LINKS) return 0;
  int hit = 0;
  for (int64_t i = m.acc_head; i < m.acc_tail + port_deferred(0) + port_deferred(1); i++) {
    accept_t *a = accept_or_deferred(i);
    for (int j = 0; j < a->nrows; j++)
      if (a->rows[j] == w) {
        if (link >= 0) a->ring_error[j] |= (uint16_t)(1u << link);
        hit++;
      }
  }
  return hit;
}

/* a latency-buffer word read with a double error: the row as read has that link word errored */
int sm_row_errored(int64_t w, int link) {
  row_t *r = row_at(w);
  if (r->w != w || !r->valid || link < 0 || link >= SM_LINKS || eff_ok(r, link) != SM_OK_EXACT) return 0;
  if (r->status[link] == SM_ST_MASKED) r->stub[link] = 0;
  r->status[link] = SM_ST_ERRORED;
  return 1;
}

/* a descriptor lost in both copies; returns the number of outstanding accepts of crossing T */
int sm_descriptor_error(int64_t T) {
  int hit = 0;
  for (int64_t i = m.acc_head; i < m.acc_tail + port_deferred(0) + port_deferred(1); i++) {
    accept_t *a = accept_or_deferred(i);
    if (a->T == T) {
      a->descriptor_error = 1;
      hit++;
    }
  }
  return hit;
}

int sm_row_status(int64_t w, int link, uint32_t *stub) {
  const row_t *r = row_at(w);
  if (r->w != w || !r->valid || link < 0 || link >= SM_LINKS || eff_ok(r, link) != SM_OK_EXACT) return -1;
  *stub = r->stub[link];
  return r->status[link];
}

/* queries */

int sm_pending(void) { return (int)(m.acc_tail - m.acc_head + port_deferred(0) + port_deferred(1)); }
int sm_outstanding(void) {
  return (int)(m.accepts_since_reset - m.completed_since_reset - m.dropped_since_reset);
}
int sm_link_state(int link) { return L(link)->state; }
int sm_link_delta(int link) { return (int)L(link)->delta; }

double sm_link_fifo_lat(int link) {
  if (link < 0 || link >= SM_LINKS) return -1;
  return L(link)->have_fifo_lat ? L(link)->fifo_lat : median_fifo_lat();
}
int sm_event_counter(void) { return (int)m.evt; }
int sm_bx(void) { return m.bx_known ? m.bx : -1; }

int sm_active(int which) {
  switch (which) {
    case SM_ACT_DEPTH:
      return m.depth;
    case SM_ACT_WINDOW:
      return m.window;
    case SM_ACT_ORBIT:
      return m.orbit;
    case SM_ACT_OFFSET:
      return m.offset;
    case SM_ACT_TRUNC:
      return m.trunc;
    case SM_ACT_ENABLE:
      return (int)m.enable;
    case SM_ACT_GUARD:
      return m.guard;
    case SM_ACT_REF_GUARD:
      return m.ref_guard;
    default:
      return -1;
  }
}

void sm_report(void) {
  printf("[model] crossings %ld, accepts %ld, fragments %ld (%ld exact, %ld lost, %ld truncated, %ld stale)\n",
         m.stat[SM_STAT_CROSSINGS], m.stat[SM_STAT_ACCEPTS], m.stat[SM_STAT_FRAGMENTS], m.stat[SM_STAT_FRAGMENTS_EXACT],
         m.stat[SM_STAT_LOST], m.stat[SM_STAT_TRUNCATED], m.stat[SM_STAT_STALE]);
  printf("[model] accepts judged against the credits and runs: %ld with one outcome allowed, %ld with more; lost "
         "events joining a run with a credit free %ld, carrying a run's count past a reset %ld\n",
         m.stat[SM_STAT_RUN_EXACT], m.stat[SM_STAT_RUN_OPEN], m.stat[SM_STAT_RUN_JOINED], m.stat[SM_STAT_RUN_CARRIED]);
  printf("[model] outputs: fragments %ld and %ld, dropped by flushes %ld and %ld, words %ld and %ld; accepts with no "
         "fragment %ld\n",
         m.ports[0].fragments, m.ports[1].fragments, m.ports[0].dropped, m.ports[1].dropped, m.ports[0].words,
         m.ports[1].words, m.stat[SM_STAT_MISSING]);
  printf("[model] returns placed exactly %ld, within bounds %ld; restart counts checked %ld; merge rule decisions %ld "
         "(%ld against accept order), by output status %ld\n",
         m.stat[SM_STAT_RETURNS_EXACT], m.stat[SM_STAT_RETURNS_BOUNDED], m.stat[SM_STAT_RESTART_FLAGS],
         m.stat[SM_STAT_MERGE_RULE], m.stat[SM_STAT_MERGE_WRONG], m.stat[SM_STAT_MERGE_STATUS]);
  printf("[model] frames %ld (%ld fully predicted, %ld link words settled by the frame), errored words %ld, "
         "out of sync %ld, readmissions %ld\n",
         m.stat[SM_STAT_FRAMES], m.stat[SM_STAT_FRAMES_EXACT], m.stat[SM_STAT_RESOLVED], m.stat[SM_STAT_ERRORED_WORDS],
         m.stat[SM_STAT_OUT_OF_SYNC], m.stat[SM_STAT_READMIT]);
}

/* pattern playback: one link word of a computed row */

int sm_row_get(int64_t w, int link, int *status, uint32_t *stub, int *ok) {
  const row_t *r = row_at(w);
  if (r->w != w || !r->valid || link < 0 || link >= SM_LINKS) return 0;
  *status = r->status[link];
  *stub = r->stub[link];
  *ok = eff_ok(r, link);
  return 1;
}

void sm_row_set(int64_t w, int link, int status, uint32_t stub, int ok) {
  row_t *r = row_at(w);
  if (r->w != w || !r->valid || link < 0 || link >= SM_LINKS) return;
  r->status[link] = (uint8_t)status;
  r->stub[link] = stub;
  r->ok[link] = (uint8_t)ok;
  r->res[link] = 0;
  r->t_pin[link] = -1;
  r->skew[link] = -1;
}

/* pattern playback: a fragment over rows whose playback timing is still open narrows it; returns 1
   while some of its rows stay open */
static int pattern_settle(const accept_t *a, const uint32_t *f, int n) {
  int candidates = smp_fragment_open(a->rows, a->nrows);
  if (!candidates) return 0;
  int judged = 0;
  for (int c = 0; c < candidates; c++) {
    if (!smp_fragment_try(c)) continue;
    uint32_t exp[SM_MAX_FRAGMENT + 8];
    int exact = 0;
    int ne = build_exact(a, exp, &exact);
    if (a->bx < 0) exact = 0;
    judged += exact;
    smp_fragment_verdict(c, !exact ? -1 : ne == n && memcmp(exp, f, sizeof(uint32_t) * (size_t)n) == 0);
  }
  smp_fragment_done(a->evt);
  return judged && smp_fragment_open(a->rows, a->nrows);
}
