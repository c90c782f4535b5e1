#include "sey_model_pattern.h"

#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "sey_model.h"
#include "sey_roc_regs.h"

#define WORDS 256
#define CANDIDATES 16
#define HISTORY 8192
#define AMBIGUOUS 4096
#define PULSES 64
/* rows after the end of a band, beyond the latency depth, within which frames and fragments must
   have settled it */
#define SETTLE_ROWS 1000
#define TEST_PULSE_CODE 5

/* register writes whose crossing is known only within a band */
enum { EV_START = 1, EV_STOP, EV_START_STOP, EV_ENABLE, EV_CONTROL, EV_RAM };

typedef struct {
  uint32_t enable;
  uint32_t control;
  int running;
  int addr;
  uint32_t ram[SM_LINKS][WORDS];
  uint8_t written[SM_LINKS][WORDS];
  uint8_t errors[SM_LINKS][WORDS];
  uint32_t flips[SM_LINKS][WORDS];
  int64_t count[SMP_STAT_SETTLED];
} play_t;

typedef struct {
  uint32_t mask;
  uint32_t unwritten;
  uint32_t errored;
  uint32_t word[SM_LINKS];
} overlay_t;

typedef struct {
  int64_t w;
  int open;
  int status[SM_LINKS];
  uint32_t stub[SM_LINKS];
  int ok[SM_LINKS];
  overlay_t ov[CANDIDATES];
} ambiguous_t;

static struct {
  play_t cur;
  int64_t w_last;

  /* register path */
  uint32_t addr_reg;
  uint32_t data_reg;
  int read_double;
  uint32_t reg_ram[SM_LINKS][WORDS];
  uint8_t reg_written[SM_LINKS][WORDS];
  uint8_t reg_errors[SM_LINKS][WORDS];
  uint32_t reg_flips[SM_LINKS][WORDS];
  int64_t write_lo, write_hi;

  /* crossing and phase of the cycle that samples the last data bit of the write now on the bus */
  int64_t sampled_w;
  int sampled_phase;

  /* the write being settled */
  int pending;
  int timed;
  int64_t ev_sampled_w;
  int ev_sampled_phase;
  int ev_type;
  int ev_link, ev_word;
  uint32_t ev_value;
  int64_t ev_lo, ev_hi;
  int64_t band_lo, band_hi;
  int ncand;
  int open_rows;
  int alive[CANDIDATES];
  int64_t cand_row[CANDIDATES];
  play_t cand[CANDIDATES];
  ambiguous_t amb[AMBIGUOUS];

  /* rows at which a test pulse acts */
  int64_t pulse_row[PULSES];
  int npulse;

  int64_t playing_w[HISTORY];
  int8_t playing[HISTORY];
  int64_t stat[SMP_STAT_COUNT];
} p;

static const char *event_name(int type) {
  switch (type) {
    case EV_START:
      return "COMMAND pattern start";
    case EV_STOP:
      return "COMMAND pattern stop";
    case EV_START_STOP:
      return "COMMAND pattern start and stop";
    case EV_ENABLE:
      return "PATTERN_ENABLE write";
    case EV_CONTROL:
      return "PATTERN_CONTROL write";
    default:
      return "PATTERN_DATA write";
  }
}

static void failp(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
static void failp(const char *fmt, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  sm_fail(buf);
}

/* life cycle */

static void config_reset(play_t *s) {
  s->enable = SEY_PATTERN_ENABLE_RESET;
  s->control = SEY_PATTERN_CONTROL_RESET;
  s->running = 0;
  s->addr = 0;
}

void smp_init(void) {
  memset(&p, 0, sizeof p);
  config_reset(&p.cur);
  p.w_last = -1;
  p.write_lo = p.write_hi = -1;
  p.sampled_w = -1;
  for (int i = 0; i < HISTORY; i++) p.playing_w[i] = -1;
  for (int i = 0; i < AMBIGUOUS; i++) p.amb[i].w = -1;
}

/* the memories keep their contents through a core reset, the registers and playback do not */
void smp_core_reset(void) {
  config_reset(&p.cur);
  p.pending = 0;
  p.npulse = 0;
  p.addr_reg = SEY_PATTERN_ADDR_RESET;
  p.data_reg = SEY_PATTERN_DATA_RESET;
  p.read_double = 0;
  for (int i = 0; i < AMBIGUOUS; i++) p.amb[i].open = 0;
}

/* playback of one row */

static void step(play_t *s, int event, int pulse) {
  int start = 0, stop = 0;
  switch (event) {
    case EV_START:
      start = 1;
      break;
    case EV_STOP:
    case EV_START_STOP:
      stop = 1;
      break;
    case EV_ENABLE:
      s->enable = p.ev_value;
      break;
    case EV_CONTROL:
      s->control = p.ev_value;
      break;
    case EV_RAM:
      s->ram[p.ev_link][p.ev_word] = p.ev_value;
      s->written[p.ev_link][p.ev_word] = 1;
      s->errors[p.ev_link][p.ev_word] = 0;
      s->flips[p.ev_link][p.ev_word] = 0;
      break;
    default:
      break;
  }
  int pulse_start = pulse && (s->control & SEY_PATTERN_ON_TEST_PULSE);
  int last = (int)(s->control & SEY_PATTERN_LAST_MASK);
  int loop = (s->control & SEY_PATTERN_LOOP) != 0;
  if (stop) {
    if (s->running) s->count[SMP_STAT_STOPS]++;
    s->running = 0;
  } else if (start || pulse_start) {
    s->running = 1;
    s->addr = 0;
    s->count[SMP_STAT_STARTS]++;
    if (pulse_start && !start) s->count[SMP_STAT_PULSE_STARTS]++;
  } else if (s->running) {
    /* a pass ends at the last address or past it, where the last address was lowered below it */
    if (s->addr >= last && loop) {
      s->addr = 0;
      s->count[SMP_STAT_LOOPS]++;
    } else if (s->addr >= last) {
      s->running = 0;
      s->count[SMP_STAT_ENDS]++;
    } else {
      s->addr++;
    }
  }
  if (s->running) {
    s->count[SMP_STAT_ROWS]++;
    for (int n = 0; n < SM_LINKS; n++)
      if ((s->enable >> n) & 1) {
        s->count[SMP_STAT_WORDS]++;
        if (!s->written[n][s->addr]) s->count[SMP_STAT_UNWRITTEN]++;
        if (s->errors[n][s->addr] == 1) s->count[SMP_STAT_PLAY_CORRECTED]++;
        if (s->errors[n][s->addr] >= 2) s->count[SMP_STAT_PLAY_UNCORRECTABLE]++;
      }
  }
}

static overlay_t overlay(const play_t *s) {
  overlay_t o;
  memset(&o, 0, sizeof o);
  if (!s->running) return o;
  o.mask = s->enable & SEY_LINK_BITS_MASK;
  for (int n = 0; n < SM_LINKS; n++)
    if ((o.mask >> n) & 1) {
      o.word[n] = s->ram[n][s->addr];
      if (!s->written[n][s->addr]) o.unwritten |= 1u << n;
      if (s->errors[n][s->addr] >= 2) {
        o.errored |= 1u << n;
        o.word[n] ^= s->flips[n][s->addr];
      }
    }
  return o;
}

static int same_overlay(const overlay_t *a, const overlay_t *b) {
  if (a->mask != b->mask || a->unwritten != b->unwritten || a->errored != b->errored) return 0;
  for (int n = 0; n < SM_LINKS; n++)
    if (((a->mask >> n) & 1) && a->word[n] != b->word[n]) return 0;
  return 1;
}

static int same_state(const play_t *a, const play_t *b) {
  return a->enable == b->enable && a->control == b->control && a->running == b->running &&
         (!a->running || a->addr == b->addr);
}

/* a replaced word is valid or empty by its stub valid bit, and errored with its stored data bits
   after a double error; a word never written is unknown */
static void apply_overlay(int64_t w, const overlay_t *o) {
  for (int n = 0; n < SM_LINKS; n++) {
    if (!((o->mask >> n) & 1)) continue;
    if ((o->unwritten >> n) & 1)
      sm_row_set(w, n, SM_ST_MASKED, 0, SM_OK_ALL);
    else if ((o->errored >> n) & 1)
      sm_row_set(w, n, SM_ST_ERRORED, o->word[n], SM_OK_EXACT);
    else
      sm_row_set(w, n, ((o->word[n] >> 27) & 1) ? SM_ST_VALID : SM_ST_EMPTY, o->word[n], SM_OK_EXACT);
  }
}

static void record_playing(int64_t w, int value) {
  p.playing_w[w % HISTORY] = w;
  p.playing[w % HISTORY] = (int8_t)value;
}

/* settling a band */

static int first_alive(void) {
  for (int c = 0; c < p.ncand; c++)
    if (p.alive[c]) return c;
  return -1;
}

static void commit(int c, int loose) {
  for (int64_t w = p.band_lo; w <= p.w_last; w++) {
    ambiguous_t *a = &p.amb[w % AMBIGUOUS];
    if (a->w != w || !a->open) continue;
    a->open = 0;
    if (!loose) {
      apply_overlay(w, &a->ov[c]);
      continue;
    }
    for (int n = 0; n < SM_LINKS; n++) {
      uint32_t bit = 1u << n;
      int differ = 0;
      for (int k = 0; k < p.ncand; k++)
        if ((a->ov[k].mask & bit) != (a->ov[c].mask & bit) || a->ov[k].word[n] != a->ov[c].word[n]) differ = 1;
      if (differ) sm_row_set(w, n, a->status[n], a->stub[n], SM_OK_ALL);
    }
  }
  p.cur = p.cand[c];
  p.pending = 0;
  p.stat[SMP_STAT_SETTLED]++;
  if (p.timed) {
    p.stat[SMP_STAT_TIMED]++;
    printf("[model] %s, last data bit sampled in the phase-%d cycle of crossing %lld, took effect in crossing %lld\n",
           event_name(p.ev_type), p.ev_sampled_phase, (long long)p.ev_sampled_w, (long long)p.ev_sampled_w + 1);
    return;
  }
  if (!p.open_rows) return;
  if (p.ev_type == EV_RAM)
    printf("[model] %s of word %d of link %d in crossings %lld..%lld first played in row %lld%s\n",
           event_name(p.ev_type), p.ev_word, p.ev_link, (long long)p.ev_lo, (long long)p.ev_hi,
           (long long)p.cand_row[c], loose ? " (taken without a match)" : "");
  else if (p.ev_type == EV_ENABLE || p.ev_type == EV_CONTROL)
    printf("[model] %s in crossings %lld..%lld acted from row %lld%s\n", event_name(p.ev_type), (long long)p.ev_lo,
           (long long)p.ev_hi, (long long)p.cand_row[c], loose ? " (taken without a match)" : "");
  else
    printf("[model] %s in crossings %lld..%lld took effect in crossing %lld, first changing row %lld%s\n",
           event_name(p.ev_type), (long long)p.ev_lo, (long long)p.ev_hi, (long long)(p.cand_row[c] - 2),
           (long long)p.cand_row[c], loose ? " (taken without a match)" : "");
}

static void settle(void) {
  if (!p.pending) return;
  int f = first_alive();
  int alive = 0;
  for (int c = 0; c < p.ncand; c++) alive += p.alive[c];
  if (alive == 1) {
    /* the timing left must have reached its row, or its event would be lost */
    if (p.cand_row[f] > p.w_last) return;
    commit(f, 0);
    return;
  }
  if (p.w_last < p.band_hi) return;
  int same = 1;
  for (int c = 0; c < p.ncand && same; c++)
    if (p.alive[c] && !same_state(&p.cand[c], &p.cand[f])) same = 0;
  for (int64_t w = p.band_lo; w <= p.w_last && same; w++) {
    ambiguous_t *a = &p.amb[w % AMBIGUOUS];
    if (a->w != w || !a->open) continue;
    for (int c = 0; c < p.ncand; c++)
      if (p.alive[c] && !same_overlay(&a->ov[c], &a->ov[f])) same = 0;
  }
  if (same) {
    commit(f, 0);
  } else if (p.w_last >= p.band_hi + sm_active(SM_ACT_DEPTH) + SETTLE_ROWS) {
    failp("%s in crossings %lld..%lld: %d timings still fit the frames and fragments at crossing %lld",
          event_name(p.ev_type), (long long)p.ev_lo, (long long)p.ev_hi, alive, (long long)p.w_last);
    commit(f, 1);
  }
}

/* a new band; an unsettled earlier one is closed first */
static void open_band(int type, int64_t w_lo, int64_t w_hi, int64_t row_lo, int64_t row_hi) {
  if (p.pending) {
    failp("%s in crossings %lld..%lld overlaps the unsettled %s", event_name(type), (long long)w_lo, (long long)w_hi,
          event_name(p.ev_type));
    commit(first_alive(), 1);
  }
  if (row_lo <= p.w_last) row_lo = p.w_last + 1;
  if (row_hi < row_lo) row_hi = row_lo;
  if (row_hi - row_lo + 1 > CANDIDATES) row_hi = row_lo + CANDIDATES - 1;
  p.pending = 1;
  p.timed = 0;
  p.ev_sampled_w = p.sampled_w;
  p.ev_sampled_phase = p.sampled_phase;
  p.ev_type = type;
  p.ev_lo = w_lo;
  p.ev_hi = w_hi;
  p.band_lo = row_lo;
  p.band_hi = row_hi;
  p.ncand = (int)(row_hi - row_lo + 1);
  p.open_rows = 0;
  for (int c = 0; c < p.ncand; c++) {
    p.alive[c] = 1;
    p.cand_row[c] = row_lo + c;
    p.cand[c] = p.cur;
  }
}

/* A write takes effect in the crossing S after the one that samples its last data bit. A start, a stop,
   a pattern word and a PATTERN_CONTROL change act on the step to the row of S + 2, a PATTERN_ENABLE
   change on the row of S. */
static void open_timed(int type, int64_t w_lo, int64_t w_hi, int64_t row_lo, int64_t row_hi, int offset) {
  if (p.sampled_w < 0) {
    failp("%s in crossings %lld..%lld without the crossing that samples its last data bit", event_name(type),
          (long long)w_lo, (long long)w_hi);
    open_band(type, w_lo, w_hi, row_lo, row_hi);
    return;
  }
  int64_t row = p.sampled_w + 1 + offset;
  open_band(type, w_lo, w_hi, row, row);
  p.timed = 1;
  if (p.cand_row[0] != row)
    failp("%s timed for row %lld, which had already been played at crossing %lld", event_name(type), (long long)row,
          (long long)p.w_last);
}

/* a register read of the pattern memory: data as stored, a double error flagged and counted */
static void reg_read_word(void) {
  int link = (int)((p.addr_reg & SEY_PATTERN_LINK_MASK) >> SEY_PATTERN_LINK_SHIFT);
  int word = (int)(p.addr_reg & SEY_PATTERN_WORD_MASK);
  int errors = p.reg_errors[link][word];
  p.data_reg = p.reg_ram[link][word];
  p.read_double = 0;
  if (!p.reg_written[link][word]) return;
  if (errors >= 2) {
    p.data_reg ^= p.reg_flips[link][word];
    p.read_double = 1;
    p.stat[SMP_STAT_READ_UNCORRECTABLE]++;
  } else if (errors == 1) {
    p.stat[SMP_STAT_READ_CORRECTED]++;
  }
}

void smp_i2c_sampled(int64_t w, int phase) {
  p.sampled_w = w;
  p.sampled_phase = phase & 1;
}

void smp_reg_write(int addr, uint32_t value, int64_t w_lo, int64_t w_hi) {
  p.write_lo = w_lo;
  p.write_hi = w_hi;
  switch (addr) {
    case SEY_REG_COMMAND: {
      /* the row of S + 2 is the first that a command taking effect in crossing S changes */
      int start = (value & SEY_COMMAND_PATTERN_START) != 0;
      int stop = (value & SEY_COMMAND_PATTERN_STOP) != 0;
      int type = start && stop ? EV_START_STOP : start ? EV_START : EV_STOP;
      if (start || stop) open_timed(type, w_lo, w_hi, w_lo + 2, w_hi + 2, 2);
      break;
    }
    case SEY_REG_PATTERN_ENABLE:
      open_timed(EV_ENABLE, w_lo, w_hi, w_lo, w_hi, 0);
      p.ev_value = value & SEY_LINK_BITS_MASK;
      break;
    case SEY_REG_PATTERN_CONTROL:
      open_timed(EV_CONTROL, w_lo, w_hi, w_lo + 2, w_hi + 2, 2);
      p.ev_value = value & (SEY_PATTERN_LAST_MASK | SEY_PATTERN_LOOP | SEY_PATTERN_ON_TEST_PULSE);
      break;
    case SEY_REG_PATTERN_ADDR:
      p.addr_reg = value & (SEY_PATTERN_AUTO_INCREMENT | SEY_PATTERN_LINK_MASK | SEY_PATTERN_WORD_MASK);
      reg_read_word();
      break;
    case SEY_REG_PATTERN_DATA: {
      /* the word reaches playback between the band's first crossing and the row three after its last */
      int link = (int)((p.addr_reg & SEY_PATTERN_LINK_MASK) >> SEY_PATTERN_LINK_SHIFT);
      int word = (int)(p.addr_reg & SEY_PATTERN_WORD_MASK);
      p.reg_ram[link][word] = value;
      p.reg_written[link][word] = 1;
      p.reg_errors[link][word] = 0;
      p.reg_flips[link][word] = 0;
      p.data_reg = value;
      open_timed(EV_RAM, w_lo, w_hi, w_lo, w_hi + 3, 2);
      p.ev_link = link;
      p.ev_word = word;
      p.ev_value = value;
      smp_data_read();
      break;
    }
    default:
      break;
  }
  p.sampled_w = -1;
}

/* a data access moves an auto-incrementing address on, from word 255 into the next link */
void smp_data_read(void) {
  if (!(p.addr_reg & SEY_PATTERN_AUTO_INCREMENT)) return;
  uint32_t index = (p.addr_reg + 1) & (SEY_PATTERN_LINK_MASK | SEY_PATTERN_WORD_MASK);
  p.addr_reg = SEY_PATTERN_AUTO_INCREMENT | index;
  reg_read_word();
}

/* bits flipped in a stored word, seen by playback and by the register path from now on; a later
   write of the word stores a fresh code word */
void smp_upset(int link, int word, uint32_t data_flips, int errors) {
  if (link < 0 || link >= SM_LINKS || word < 0 || word >= WORDS) return;
  if (p.pending) failp("upset of word %d of link %d while the %s is unsettled", word, link, event_name(p.ev_type));
  p.reg_errors[link][word] = (uint8_t)errors;
  p.reg_flips[link][word] = data_flips;
  p.cur.errors[link][word] = (uint8_t)errors;
  p.cur.flips[link][word] = data_flips;
  for (int c = 0; c < p.ncand; c++) {
    p.cand[c].errors[link][word] = (uint8_t)errors;
    p.cand[c].flips[link][word] = data_flips;
  }
}

/* crossings */

void smp_crossing(int64_t w, int serve, int byte, int in_reset) {
  p.w_last = w;
  if (in_reset) {
    record_playing(w, 0);
    return;
  }
  if (serve) {
    sm_fcmd_t c = sm_fcmd_decode((uint8_t)byte);
    if (c.valid && c.code == TEST_PULSE_CODE && p.npulse < PULSES) p.pulse_row[p.npulse++] = w + 2;
  }
  int pulse = 0;
  for (int i = 0; i < p.npulse; i++)
    if (p.pulse_row[i] == w) {
      pulse = 1;
      p.pulse_row[i--] = p.pulse_row[--p.npulse];
    }

  if (!p.pending) {
    step(&p.cur, 0, pulse);
    overlay_t o = overlay(&p.cur);
    apply_overlay(w, &o);
    record_playing(w, p.cur.running);
    return;
  }

  overlay_t ov[CANDIDATES];
  int f = -1, agree = 1, playing = -2;
  for (int c = 0; c < p.ncand; c++) {
    if (!p.alive[c]) continue;
    step(&p.cand[c], p.cand_row[c] == w ? p.ev_type : 0, pulse);
    ov[c] = overlay(&p.cand[c]);
    if (f < 0) {
      f = c;
      playing = p.cand[c].running;
    } else {
      if (!same_overlay(&ov[c], &ov[f])) agree = 0;
      if (p.cand[c].running != playing) playing = -1;
    }
  }
  record_playing(w, playing);
  if (agree) {
    apply_overlay(w, &ov[f]);
  } else {
    ambiguous_t *a = &p.amb[w % AMBIGUOUS];
    a->w = w;
    a->open = 1;
    p.open_rows++;
    for (int n = 0; n < SM_LINKS; n++) {
      a->status[n] = SM_ST_MASKED;
      a->stub[n] = 0;
      a->ok[n] = SM_OK_ALL;
      sm_row_get(w, n, &a->status[n], &a->stub[n], &a->ok[n]);
    }
    memcpy(a->ov, ov, sizeof ov);
  }
  settle();
}

/* frames of unsettled rows */

int smp_frame_owned(int64_t w) {
  const ambiguous_t *a = &p.amb[((w % AMBIGUOUS) + AMBIGUOUS) % AMBIGUOUS];
  return p.pending && a->w == w && a->open;
}

static uint64_t frame_slot(const uint32_t *frame, int slot) {
  uint64_t v = 0;
  for (int i = 0; i < 37; i++) {
    int b = 37 * slot + i;
    v |= (uint64_t)((frame[b / 32] >> (b % 32)) & 1) << i;
  }
  return v;
}

/* the frame a row gives under one timing, with the bits known of each slot; 0 when a link of the row is
   not known exactly */
static int predict(const ambiguous_t *a, const overlay_t *o, uint64_t *slot, uint64_t *known) {
  uint32_t stub[SM_LINKS];
  int valid[SM_LINKS];
  for (int n = 0; n < SM_LINKS; n++) {
    if ((o->mask >> n) & 1) {
      if ((o->unwritten >> n) & 1) return 0;
      stub[n] = o->word[n];
      valid[n] = !((o->errored >> n) & 1) && ((o->word[n] >> 27) & 1);
    } else if (a->ok[n] == SM_OK_MASKED) {
      stub[n] = 0;
      valid[n] = 0;
    } else {
      if (a->ok[n] != SM_OK_EXACT) return 0;
      stub[n] = a->stub[n];
      valid[n] = a->status[n] == SM_ST_VALID;
    }
  }
  int used[SM_LINKS] = {0};
  for (int s = 0; s < SM_SLOTS; s++) {
    int best = -1;
    for (int n = 0; n < SM_LINKS; n++) {
      if (!valid[n] || used[n]) continue;
      if (best < 0 || ((stub[n] >> 23) & 0xF) > ((stub[best] >> 23) & 0xF)) best = n;
    }
    slot[s] = 0;
    known[s] = ~0ull;
    if (best < 0) continue;
    used[best] = 1;
    uint32_t bits;
    slot[s] = (1ull << 36) | ((uint64_t)best << 32) | sm_coord_slot_stub(a->w, best, stub[best], &bits);
    known[s] = ~0ull << 32 | bits;
  }
  return 1;
}

int smp_frame(int64_t w, const uint32_t *frame) {
  ambiguous_t *a = &p.amb[w % AMBIGUOUS];
  uint64_t seen[SM_SLOTS];
  for (int s = 0; s < SM_SLOTS; s++) seen[s] = frame_slot(frame, s);
  int before = 0, after = 0;
  for (int c = 0; c < p.ncand; c++) {
    if (!p.alive[c]) continue;
    before++;
    uint64_t expect[SM_SLOTS], known[SM_SLOTS];
    int differ = 0;
    if (predict(a, &a->ov[c], expect, known))
      for (int s = 0; s < SM_SLOTS; s++)
        if ((expect[s] ^ seen[s]) & known[s]) differ = 1;
    if (differ)
      p.alive[c] = 0;
    else
      after++;
  }
  if (after < before) p.stat[SMP_STAT_PRUNED]++;
  if (after == 0) {
    failp("row %lld: the frame fits no timing of the %s in crossings %lld..%lld (slots %010llx %010llx %010llx "
          "%010llx)",
          (long long)w, event_name(p.ev_type), (long long)p.ev_lo, (long long)p.ev_hi, (unsigned long long)seen[0],
          (unsigned long long)seen[1], (unsigned long long)seen[2], (unsigned long long)seen[3]);
    for (int c = 0; c < p.ncand; c++) p.alive[c] = 1;
    commit(0, 1);
    return 1;
  }
  sm_pass();
  settle();
  return 0;
}

/* fragments over unsettled rows: each timing left is written into the rows in turn and the
   reference model builds the fragment it gives */

int smp_fragment_open(const int64_t *rows, int nrows) {
  if (!p.pending) return 0;
  for (int i = 0; i < nrows; i++)
    if (smp_frame_owned(rows[i])) return p.ncand;
  return 0;
}

int smp_fragment_try(int c) {
  if (c < 0 || c >= p.ncand || !p.alive[c]) return 0;
  for (int64_t w = p.band_lo; w <= p.w_last; w++) {
    const ambiguous_t *a = &p.amb[w % AMBIGUOUS];
    if (a->w == w && a->open) apply_overlay(w, &a->ov[c]);
  }
  return 1;
}

static int fragment_before, fragment_after;

void smp_fragment_verdict(int c, int fits) {
  fragment_before++;
  if (fits == 0) p.alive[c] = 0;
  if (fits != 0) fragment_after++;
}

void smp_fragment_done(uint32_t evt) {
  for (int64_t w = p.band_lo; w <= p.w_last; w++) {
    const ambiguous_t *a = &p.amb[w % AMBIGUOUS];
    if (a->w != w || !a->open) continue;
    uint32_t tried = 0;
    for (int c = 0; c < p.ncand; c++) tried |= a->ov[c].mask;
    for (int n = 0; n < SM_LINKS; n++)
      if ((tried >> n) & 1) sm_row_set(w, n, a->status[n], a->stub[n], a->ok[n]);
  }
  if (fragment_after < fragment_before) p.stat[SMP_STAT_PRUNED]++;
  if (fragment_before > 0 && fragment_after == 0) {
    failp("evt %u: the fragment fits no timing of the %s in crossings %lld..%lld", evt, event_name(p.ev_type),
          (long long)p.ev_lo, (long long)p.ev_hi);
    for (int c = 0; c < p.ncand; c++) p.alive[c] = 1;
    commit(0, 1);
  } else {
    settle();
  }
  fragment_before = fragment_after = 0;
}

/* queries */

uint32_t smp_addr_reg(void) { return p.addr_reg | (p.read_double ? SEY_PATTERN_READ_ERROR : 0); }
uint32_t smp_data_reg(void) { return p.data_reg; }

void smp_last_write(int64_t *w_lo, int64_t *w_hi) {
  *w_lo = p.write_lo;
  *w_hi = p.write_hi;
}

/* 1 if playback ran in every row from w_lo to w_hi, 0 if in none, -1 otherwise */
int smp_playing(int64_t w_lo, int64_t w_hi) {
  int seen_on = 0, seen_off = 0;
  for (int64_t w = w_lo; w <= w_hi; w++) {
    if (w < 0 || p.playing_w[w % HISTORY] != w) return -1;
    int v = p.playing[w % HISTORY];
    if (v == 1)
      seen_on = 1;
    else if (v == 0)
      seen_off = 1;
    else
      return -1;
  }
  if (seen_on && seen_off) return -1;
  return seen_on ? 1 : 0;
}

int64_t smp_stat(int which) {
  if (which < 0 || which >= SMP_STAT_COUNT) return 0;
  if (which < SMP_STAT_SETTLED) return p.cur.count[which];
  return p.stat[which];
}
