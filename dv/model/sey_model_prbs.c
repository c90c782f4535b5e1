#include "sey_model_prbs.h"

#include <stdio.h>
#include <string.h>

#include "sey_model.h"
#include "sey_roc_regs.h"

#define CROSSING_PS 25000
#define PINS 64
#define WRITES 32
#define KEPT 8192
#define LOCK_PAIRS 16
#define LOSS_PAIRS 4
#define COUNTER_MAX 0xFFFFu
#define COUNTER_ERRORS 200
#define COUNTER_LOSSES 216
#define COUNTER_MONITOR 160
#define EVENT_ERROR 32
#define EVENT_LOSS 33
#define ALARM_BIT 16

typedef struct {
  uint32_t pair;
  uint8_t normal;
  int64_t t_pin;
} pin_t;

typedef struct {
  pin_t pins[PINS];
  int64_t npins;
  int on;
  int have_history;
  uint32_t history;
  int locked;
  int clean_run;
  int bad_run;
  uint32_t errors;
  uint32_t losses;
  int64_t stat[SM_PRBS_STAT_COUNT];
} checker_t;

typedef struct {
  int addr;
  uint32_t value;
  int64_t w;
} write_t;

typedef struct {
  int64_t w;
  uint16_t status;
  uint8_t alarm;
  uint16_t errors[SM_LINKS];
  uint16_t losses[SM_LINKS];
  uint16_t event_error;
  uint16_t event_loss;
} kept_t;

static struct {
  checker_t link[SM_LINKS];
  uint32_t enable;
  write_t writes[WRITES];
  int nwrites;
  uint32_t event_error;
  uint32_t event_loss;
  int alarm;
  /* monitor events of the pairs of the crossing before, signalled in this one */
  int pending_error;
  int pending_loss;
  kept_t kept[KEPT];
} q;

static uint32_t saturate(uint32_t v) { return v < COUNTER_MAX ? v + 1 : COUNTER_MAX; }

uint32_t sm_prbs_predict(uint32_t previous, uint32_t pair) {
  /* bit k of the stream is b(k - 31) ^ b(k - 28), bit 31 of a pair first */
  uint64_t stream = ((uint64_t)previous << 32) | pair;
  return (uint32_t)((stream >> 31) ^ (stream >> 28));
}

static void counters_clear(void) {
  for (int n = 0; n < SM_LINKS; n++) {
    q.link[n].errors = 0;
    q.link[n].losses = 0;
  }
  q.event_error = 0;
  q.event_loss = 0;
}

static void checker_stop(checker_t *c) {
  c->on = 0;
  c->locked = 0;
  c->clean_run = 0;
  c->bad_run = 0;
  c->have_history = 0;
}

void sm_prbs_init(void) {
  memset(&q, 0, sizeof q);
  for (int i = 0; i < KEPT; i++) q.kept[i].w = -1;
}

void sm_prbs_core_reset(void) {
  for (int n = 0; n < SM_LINKS; n++) checker_stop(&q.link[n]);
  q.enable = SEY_PRBS_ENABLE_RESET;
  q.nwrites = 0;
  q.alarm = 0;
  q.pending_error = 0;
  q.pending_loss = 0;
  counters_clear();
}

void sm_prbs_push(int link, uint32_t pair, int st0, int st1, int64_t t_pin_ps) {
  if (link < 0 || link >= SM_LINKS) return;
  checker_t *c = &q.link[link];
  pin_t *p = &c->pins[c->npins % PINS];
  p->pair = pair;
  p->normal = st0 == SM_RX_NORMAL && st1 == SM_RX_NORMAL;
  p->t_pin = t_pin_ps;
  c->npins++;
}

void sm_prbs_reg_write(int addr, uint32_t value, int64_t w_lo, int64_t w_hi) {
  (void)w_hi;
  if (addr != SEY_REG_PRBS_ENABLE && addr != SEY_REG_COMMAND && addr != SEY_REG_COUNTER_CLEAR &&
      addr != SEY_REG_ALARM)
    return;
  if (q.nwrites >= WRITES) {
    sm_fail("PRBS model register write queue full");
    return;
  }
  q.writes[q.nwrites].addr = addr;
  q.writes[q.nwrites].value = value;
  q.writes[q.nwrites].w = w_lo;
  q.nwrites++;
}

static void apply_write(const write_t *x) {
  switch (x->addr) {
    case SEY_REG_PRBS_ENABLE:
      for (int n = 0; n < SM_LINKS; n++) {
        int was = (q.enable >> n) & 1, now = (x->value >> n) & 1;
        if (now && !was) {
          checker_stop(&q.link[n]);
          q.link[n].on = 1;
        } else if (!now && was) {
          checker_stop(&q.link[n]);
        }
      }
      q.enable = x->value & SEY_LINK_BITS_MASK;
      break;
    case SEY_REG_COMMAND:
      if (x->value & SEY_COMMAND_CLEAR_COUNTERS) counters_clear();
      break;
    case SEY_REG_COUNTER_CLEAR: {
      int index = (int)(x->value & SEY_COUNTER_INDEX_MASK);
      if (index >= COUNTER_ERRORS && index < COUNTER_ERRORS + SM_LINKS) q.link[index - COUNTER_ERRORS].errors = 0;
      if (index >= COUNTER_LOSSES && index < COUNTER_LOSSES + SM_LINKS) q.link[index - COUNTER_LOSSES].losses = 0;
      if (index == COUNTER_MONITOR + EVENT_ERROR) q.event_error = 0;
      if (index == COUNTER_MONITOR + EVENT_LOSS) q.event_loss = 0;
      break;
    }
    default:
      if ((x->value >> ALARM_BIT) & 1) q.alarm = 0;
      break;
  }
}

/* the pair read from the FIFO in the crossing at t_ps: the one whose second word was sampled the
   link's pin-to-input time before it */
static const pin_t *pair_read(const checker_t *c, int link, int64_t t_ps) {
  double lat = sm_link_fifo_lat(link);
  if (lat < 0) return NULL;
  double target = (double)t_ps - lat * CROSSING_PS;
  for (int64_t i = c->npins - 1; i >= 0 && i >= c->npins - PINS; i--) {
    const pin_t *p = &c->pins[i % PINS];
    double d = (double)p->t_pin - target;
    if (d < -CROSSING_PS) break;
    if (d > -CROSSING_PS / 2 && d <= CROSSING_PS / 2) return p;
  }
  return NULL;
}

int64_t sm_prbs_pin_boundary(int link, int64_t t_row_ps) {
  double lat = sm_link_fifo_lat(link);
  if (lat < 0) return -1;
  return t_row_ps - (int64_t)(lat * CROSSING_PS) - CROSSING_PS / 2;
}

static void keep(int64_t w) {
  kept_t *k = &q.kept[((w % KEPT) + KEPT) % KEPT];
  k->w = w;
  k->status = 0;
  for (int n = 0; n < SM_LINKS; n++) {
    if (q.link[n].locked) k->status |= (uint16_t)(1u << n);
    k->errors[n] = (uint16_t)q.link[n].errors;
    k->losses[n] = (uint16_t)q.link[n].losses;
  }
  k->alarm = (uint8_t)q.alarm;
  k->event_error = (uint16_t)q.event_error;
  k->event_loss = (uint16_t)q.event_loss;
}

static int is_clear(const write_t *x) { return x->addr == SEY_REG_COMMAND || x->addr == SEY_REG_COUNTER_CLEAR; }

/* a counter clear in crossing w holds the counter at 0 through w, so it acts after the pairs of w */
static void apply_writes(int64_t w, int clears, int in_reset) {
  for (int i = 0; i < q.nwrites; i++)
    if (q.writes[i].w <= w && is_clear(&q.writes[i]) == clears) {
      if (!in_reset) apply_write(&q.writes[i]);
      q.writes[i--] = q.writes[--q.nwrites];
    }
}

void sm_prbs_crossing(int64_t w, int64_t t_ps, int in_reset) {
  apply_writes(w, 0, in_reset);
  /* an alarm clear comes in the first cycle of w, ahead of the events of w - 1 */
  if (!in_reset) {
    if (q.pending_error) q.event_error = saturate(q.event_error);
    if (q.pending_loss) q.event_loss = saturate(q.event_loss);
    if (q.pending_error || q.pending_loss) q.alarm = 1;
  }
  int any_error = 0, any_loss = 0;
  for (int n = 0; n < SM_LINKS && !in_reset; n++) {
    checker_t *c = &q.link[n];
    if (!c->on) continue;
    const pin_t *p = pair_read(c, n, t_ps);
    int clean;
    c->stat[SM_PRBS_STAT_PAIRS]++;
    if (!p) {
      /* nothing delivered: errored, history kept */
      c->stat[SM_PRBS_STAT_MISSING]++;
      clean = 0;
    } else {
      /* the first pair has nothing before it to be predicted from */
      clean = c->have_history && p->normal && sm_prbs_predict(c->history, p->pair) == p->pair;
      c->history = p->pair;
      c->have_history = 1;
    }
    if (!clean) c->stat[SM_PRBS_STAT_ERRORED]++;
    if (!c->locked) {
      c->clean_run = clean ? c->clean_run + 1 : 0;
      if (c->clean_run >= LOCK_PAIRS) {
        c->locked = 1;
        c->bad_run = 0;
        c->stat[SM_PRBS_STAT_LOCKS]++;
      }
    } else if (clean) {
      c->bad_run = 0;
    } else {
      /* the pair that completes the run of four is counted, then the lock is lost */
      c->errors = saturate(c->errors);
      c->stat[SM_PRBS_STAT_COUNTED]++;
      any_error = 1;
      if (++c->bad_run >= LOSS_PAIRS) {
        c->locked = 0;
        c->clean_run = 0;
        c->losses = saturate(c->losses);
        c->stat[SM_PRBS_STAT_LOSSES]++;
        any_loss = 1;
      }
    }
  }
  q.pending_error = any_error;
  q.pending_loss = any_loss;
  apply_writes(w, 1, in_reset);
  keep(w);
}

int64_t sm_prbs_value(int what, int index, int64_t w) {
  const kept_t *k = &q.kept[((w % KEPT) + KEPT) % KEPT];
  if (k->w != w) return -1;
  switch (what) {
    case SM_PRBS_STATUS:
      return k->status;
    case SM_PRBS_ALARM:
      return k->alarm;
    default:
      if (index >= COUNTER_ERRORS && index < COUNTER_ERRORS + SM_LINKS) return k->errors[index - COUNTER_ERRORS];
      if (index >= COUNTER_LOSSES && index < COUNTER_LOSSES + SM_LINKS) return k->losses[index - COUNTER_LOSSES];
      if (index == COUNTER_MONITOR + EVENT_ERROR) return k->event_error;
      if (index == COUNTER_MONITOR + EVENT_LOSS) return k->event_loss;
      return -1;
  }
}

int sm_prbs_read_ok(int what, int index, uint32_t value, int64_t w_lo, int64_t w_hi) {
  for (int64_t w = w_lo; w <= w_hi; w++)
    if (sm_prbs_value(what, index, w) == (int64_t)value) return 1;
  return 0;
}

uint32_t sm_prbs_enabled(void) { return q.enable; }

int64_t sm_prbs_stat(int link, int which) {
  if (link < 0 || link >= SM_LINKS || which < 0 || which >= SM_PRBS_STAT_COUNT) return 0;
  return q.link[link].stat[which];
}
