#include "sey_model_spy.h"

#include <stdio.h>
#include <string.h>

#include "sey_model.h"
#include "sey_model_pattern.h"
#include "sey_roc_regs.h"

#define WORDS 64
#define HISTORY 256
#define SETTLE 8
#define WRITES 32
#define TRIGGERS 64
#define KEPT 8192

enum { IDLE = 0, ARMED, TRIGGERED, DONE };
enum { SOURCE_COMMAND = 0, SOURCE_ACCEPT, SOURCE_BC0, SOURCE_ERROR, SOURCE_OUT_OF_SYNC };

typedef struct {
  int64_t w;
  uint64_t word;
  int open;
} row_word_t;

typedef struct {
  uint64_t word;
  int open;
  int errors;
  uint64_t flips;
} stored_t;

typedef struct {
  int addr;
  uint32_t value;
  int64_t w;
} write_t;

static struct {
  uint32_t control;
  int link, source, pre;
  int state;
  int64_t arm_w, trig_w, last_w;
  int trig_bx;
  uint32_t status_before_arm;
  int64_t triggers[TRIGGERS];
  int ntriggers;
  int64_t oos_row[SM_LINKS];
  row_word_t history[HISTORY];
  stored_t mem[WORDS];
  int64_t settle_at;
  write_t writes[WRITES];
  int nwrites;
  /* register side */
  int addr;
  int autoinc;
  int not_ready;
  int double_error;
  int word_status;
  uint32_t data;
  int64_t kept_w[KEPT];
  uint32_t kept[KEPT];
  int64_t stat[SM_SPY_STAT_COUNT];
} s;

void sm_spy_init(void) {
  memset(&s, 0, sizeof s);
  for (int i = 0; i < KEPT; i++) s.kept_w[i] = -1;
  for (int i = 0; i < HISTORY; i++) s.history[i].w = -1;
  for (int n = 0; n < SM_LINKS; n++) s.oos_row[n] = -1;
  s.settle_at = -1;
}

void sm_spy_core_reset(void) {
  s.control = SEY_SPY_CONTROL_RESET;
  s.state = IDLE;
  s.ntriggers = 0;
  s.nwrites = 0;
  s.settle_at = -1;
  s.addr = 0;
  s.autoinc = 0;
  s.not_ready = 0;
  s.double_error = 0;
  s.word_status = 0;
  s.data = 0;
  s.trig_bx = 0;
}

void sm_spy_reg_write(int addr, uint32_t value, int64_t w_lo, int64_t w_hi) {
  (void)w_hi;
  if (addr != SEY_REG_SPY_CONTROL && addr != SEY_REG_COMMAND && addr != SEY_REG_SPY_ADDR) return;
  if (s.nwrites >= WRITES) {
    sm_fail("spy model register write queue full");
    return;
  }
  s.writes[s.nwrites].addr = addr;
  s.writes[s.nwrites].value = value;
  s.writes[s.nwrites].w = w_lo;
  s.nwrites++;
}

void sm_spy_out_of_sync(int link, int64_t row) {
  if (link >= 0 && link < SM_LINKS) s.oos_row[link] = row;
}

/* the selected link's word in a row as the model has it; open while the model allows several */
static row_word_t row_word(int64_t w) {
  row_word_t r = {w, 0, 1};
  int status, ok;
  uint32_t stub;
  if (!sm_row_get(w, s.link, &status, &stub, &ok)) return r;
  if (ok == SM_OK_MASKED) {
    r.word = (uint64_t)SM_ST_MASKED << 32;
    r.open = 0;
  } else if (ok == SM_OK_EXACT) {
    if (status == SM_ST_MASKED) stub = 0;
    r.word = ((uint64_t)status << 32) | stub;
    r.open = 0;
  }
  return r;
}

static void take_row(int64_t w) {
  if (w < 0) return;
  row_word_t *h = &s.history[w % HISTORY];
  if (h->w != w && w < s.arm_w + 2) return;
  *h = row_word(w);
}

static void store_capture(int keep_upsets) {
  for (int i = 0; i < WORDS; i++) {
    int64_t w = s.trig_w - s.pre + i;
    const row_word_t *h = &s.history[w % HISTORY];
    stored_t *m = &s.mem[i];
    m->word = h->w == w ? h->word : 0;
    m->open = h->w == w ? h->open : 1;
    if (!keep_upsets) {
      m->errors = 0;
      m->flips = 0;
    }
  }
}

static int done_at(int64_t w) { return s.state == DONE && w > s.last_w; }

static void read_word(int64_t w) {
  s.stat[SM_SPY_STAT_READS]++;
  s.double_error = 0;
  if (!done_at(w)) {
    s.not_ready = 1;
    s.word_status = 0;
    s.data = 0;
    s.stat[SM_SPY_STAT_NOT_READY]++;
    return;
  }
  const stored_t *m = &s.mem[s.addr];
  uint64_t word = m->word;
  if (m->open) s.stat[SM_SPY_STAT_OPEN]++;
  if (m->errors == 1) s.stat[SM_SPY_STAT_CORRECTED]++;
  if (m->errors >= 2) {
    s.stat[SM_SPY_STAT_UNCORRECTABLE]++;
    word ^= m->flips;
    s.double_error = 1;
  }
  s.not_ready = 0;
  s.word_status = (int)((word >> 32) & 3);
  s.data = (uint32_t)word;
}

static void apply_write(const write_t *x, int64_t w) {
  switch (x->addr) {
    case SEY_REG_SPY_CONTROL:
      s.control = x->value;
      break;
    case SEY_REG_SPY_ADDR:
      s.addr = (int)(x->value & (WORDS - 1));
      s.autoinc = (int)((x->value >> 31) & 1);
      read_word(w);
      break;
    default:
      if (x->value & SEY_COMMAND_SPY_ARM) {
        if (s.state == ARMED || s.state == TRIGGERED) s.stat[SM_SPY_STAT_REARMS]++;
        s.stat[SM_SPY_STAT_ARMS]++;
        s.status_before_arm = (uint32_t)(sm_spy_status(w - 1) < 0 ? 0 : sm_spy_status(w - 1));
        s.state = ARMED;
        s.arm_w = w;
        s.link = (int)((s.control & SEY_SPY_LINK_MASK) >> SEY_SPY_LINK_SHIFT);
        s.source = (int)((s.control & SEY_SPY_SOURCE_MASK) >> SEY_SPY_SOURCE_SHIFT);
        s.pre = (int)((s.control & SEY_SPY_PRETRIGGER_MASK) >> SEY_SPY_PRETRIGGER_SHIFT);
        s.ntriggers = 0;
        s.settle_at = -1;
      }
      if (x->value & SEY_COMMAND_SPY_TRIGGER) {
        if (s.state == ARMED && s.source == SOURCE_COMMAND && s.ntriggers < TRIGGERS)
          s.triggers[s.ntriggers++] = w + 2;
        else
          s.stat[SM_SPY_STAT_IGNORED_COMMANDS]++;
      }
      break;
  }
}

static int listed_trigger(int64_t w) {
  int hit = 0;
  for (int i = 0; i < s.ntriggers; i++) {
    if (s.triggers[i] == w) hit = 1;
    if (s.triggers[i] <= w) s.triggers[i--] = s.triggers[--s.ntriggers];
  }
  return hit;
}

/* whether row w triggers; sets *open when the model cannot tell */
static int is_trigger(int64_t w, int *open) {
  *open = 0;
  switch (s.source) {
    case SOURCE_COMMAND:
    case SOURCE_ACCEPT:
      return listed_trigger(w);
    case SOURCE_BC0: {
      int a = sm_aligned_crossing(w);
      if (a < 0) *open = 1;
      return a == 0;
    }
    case SOURCE_ERROR: {
      const row_word_t *h = &s.history[w % HISTORY];
      if (h->w != w || h->open) {
        *open = 1;
        return 0;
      }
      return (int)((h->word >> 32) & 3) == SM_ST_ERRORED;
    }
    case SOURCE_OUT_OF_SYNC:
      return s.oos_row[s.link] == w;
    default:
      return 0;
  }
}

static uint32_t status_now(int64_t w) {
  uint32_t v = 0;
  if (s.state == ARMED) v = w > s.arm_w ? SEY_SPY_ARMED : s.status_before_arm;
  if (s.state == TRIGGERED || (s.state == DONE && w <= s.last_w)) v = SEY_SPY_TRIGGERED;
  if (s.state == DONE && w > s.last_w) v = SEY_SPY_DONE;
  if (v & (SEY_SPY_TRIGGERED | SEY_SPY_DONE))
    v |= ((uint32_t)s.trig_bx << SEY_SPY_TRIGGER_BX_SHIFT) & SEY_SPY_TRIGGER_BX_MASK;
  return v;
}

void sm_spy_crossing(int64_t w, int serve, int byte, int in_reset) {
  int64_t k = ((w % KEPT) + KEPT) % KEPT;
  if (in_reset) {
    s.nwrites = 0;
    s.kept_w[k] = w;
    s.kept[k] = 0;
    return;
  }
  for (int i = 0; i < s.nwrites; i++)
    if (s.writes[i].w <= w) {
      write_t x = s.writes[i];
      s.writes[i--] = s.writes[--s.nwrites];
      apply_write(&x, w);
    }
  if (serve) {
    sm_fcmd_t c = sm_fcmd_decode((uint8_t)byte);
    if (c.valid && c.l1a && s.state == ARMED && s.source == SOURCE_ACCEPT && s.ntriggers < TRIGGERS)
      s.triggers[s.ntriggers++] = w + 2;
  }

  /* rows of the selected link, taken again once frames have settled them */
  if (s.state == ARMED || s.state == TRIGGERED || s.settle_at >= w) {
    take_row(w);
    take_row(w - SETTLE);
  }
  if (s.state == ARMED && w >= s.arm_w + 2) {
    int open;
    int hit = is_trigger(w, &open);
    if (open) s.stat[SM_SPY_STAT_OPEN]++;
    if (hit && w - (s.arm_w + 2) < s.pre) s.stat[SM_SPY_STAT_EARLY]++;
    if (hit && w - (s.arm_w + 2) >= s.pre) {
      s.state = TRIGGERED;
      s.trig_w = w;
      s.trig_bx = sm_bx();
      s.last_w = w + WORDS - 1 - s.pre;
      s.stat[SM_SPY_STAT_TRIGGERS]++;
    }
  }
  if (s.state == TRIGGERED && w == s.last_w) {
    s.state = DONE;
    s.settle_at = w + SETTLE;
    s.stat[SM_SPY_STAT_DONE]++;
    store_capture(0);
  }
  if (s.state == DONE && w == s.settle_at) store_capture(1);
  s.kept_w[k] = w;
  s.kept[k] = status_now(w);
}

void sm_spy_data_read(int64_t w) {
  if (!s.autoinc) return;
  s.addr = (s.addr + 1) % WORDS;
  read_word(w);
}

uint32_t sm_spy_addr_reg(void) {
  return ((uint32_t)s.autoinc << 31) | ((uint32_t)s.double_error << 30) | ((uint32_t)s.not_ready << 29) |
         ((uint32_t)s.word_status << 16) | (uint32_t)s.addr;
}

uint32_t sm_spy_data_reg(void) { return s.data; }

int64_t sm_spy_status(int64_t w) {
  int64_t k = ((w % KEPT) + KEPT) % KEPT;
  return s.kept_w[k] == w ? (int64_t)s.kept[k] : -1;
}

int sm_spy_status_ok(uint32_t value, int64_t w_lo, int64_t w_hi) {
  for (int64_t w = w_lo; w <= w_hi; w++) {
    int64_t v = sm_spy_status(w);
    if (v < 0) continue;
    /* the crossing field is shown once a trigger was taken */
    uint32_t mask = (v & (SEY_SPY_TRIGGERED | SEY_SPY_DONE)) ? 0xFFFFFFFFu : 0x0000FFFFu;
    if (((uint32_t)v & mask) == (value & mask)) return 1;
  }
  return 0;
}

int64_t sm_spy_word(int addr) {
  if (addr < 0 || addr >= WORDS || s.mem[addr].open) return -1;
  return (int64_t)s.mem[addr].word;
}

void sm_spy_upset(int addr, uint64_t data_flips, int errors) {
  if (addr < 0 || addr >= WORDS) return;
  s.mem[addr].errors += errors;
  s.mem[addr].flips ^= data_flips;
}

int64_t sm_spy_stat(int which) { return (which >= 0 && which < SM_SPY_STAT_COUNT) ? s.stat[which] : 0; }
