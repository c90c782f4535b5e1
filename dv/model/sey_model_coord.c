#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "sey_model.h"
#include "sey_roc_regs.h"

#define COORD_INDEX_MASK (SEY_COORD_TABLE_MASK | SEY_COORD_ENTRY_MASK)
#define COUNTER_CORRECTED (SEY_CNT_MON_BASE + SEY_MON_COORD_CORRECTED)
#define COUNTER_UNCORRECTABLE (SEY_CNT_MON_BASE + SEY_MON_COORD_UNCORRECTABLE)

#define NEVER INT64_MAX
#define VERSIONS 8
#define ENABLES 16384
#define ACCESSES 65536
#define UPSETS 1024
#define CANDIDATES 64
#define COUNTER_MAX 0xFFFF
#define CYCLES 64
/* crossings that the scrubber is followed behind the last crossing, for stimulus reported late */
#define SCRUB_LAG 4
/* a visit that reads an entry in crossing x writes it back by x + 2 at the latest, so a read from
   then on sees the rewritten word */
#define WRITE_BACK_REACH 2
/* crossings from a scrubber read to its count and to COORD_STATUS */
#define COUNT_REACH 2
/* crossings allowed on top of the bound of one scrub pass for the pipeline from a visit to its count */
#define SCRUB_MARGIN 4

typedef struct {
  int64_t from;
  uint16_t angle;
  uint8_t written;
  uint32_t flips;
  int upset;
} version_t;

typedef struct {
  int link, entry;
  int errors;
  uint32_t flips;
  int64_t from;
  int64_t cancel;
  /* may never be visited, because a visit before a core reset may have rewritten the word */
  int optional;
  /* the scrubber read that found it and the write-back, where the scrubber is followed */
  int64_t read_at;
  int64_t written_back_at;
} upset_t;

typedef struct {
  int64_t from;
  uint32_t mask;
} enable_t;

static struct {
  version_t table[SM_LINKS][SM_COORD_ENTRIES][VERSIONS];
  int nversions[SM_LINKS][SM_COORD_ENTRIES];
  enable_t enable[ENABLES];
  int nenable;
  /* slow-control accesses: at the free edge of a crossing, or at the free edge of the next one */
  int64_t access[ACCESSES];
  uint8_t access_next[ACCESSES];
  int naccess;
  upset_t upset[UPSETS];
  int nupset;
  /* a clear of each counter, known within crossings lo to hi */
  int64_t counter_clear[2];
  int64_t counter_clear_lo[2];
  int64_t status_clear;
  /* register path: the address and the last entry loaded into COORD_DATA */
  uint32_t addr_reg;
  int loaded;
  int load_link, load_entry;
  int64_t load_w;
  uint32_t written_data;
  /* a latched value seen by a check holds until the next clear */
  int settled;
  uint32_t settled_status;
  uint32_t candidate[CANDIDATES];
  int ncandidate;
  /* the scrubber, followed read by read from a core reset while every input is known */
  int exact;
  int64_t done;
  int64_t last_crossing;
  int scrub_table, scrub_entry;
  int pending;
  int pending_upset;
  int64_t cycles_w[CYCLES];
  int cycles[CYCLES];
} c;

static void failc(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
static void failc(const char *fmt, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  sm_fail(buf);
}

static void lose_track(int64_t w, const char *why) {
  if (!c.exact) return;
  c.exact = 0;
  printf("[model] coordinate scrubber no longer followed from crossing %lld: %s\n", (long long)w, why);
}

static int popcount(uint32_t v) {
  int n = 0;
  for (; v; v &= v - 1) n++;
  return n;
}

static int valid_entry(int link, int entry) {
  return link >= 0 && link < SM_LINKS && entry >= 0 && entry < SM_COORD_ENTRIES;
}

/* life cycle */

void smc_init(void) {
  memset(&c, 0, sizeof c);
  for (int n = 0; n < SM_LINKS; n++)
    for (int e = 0; e < SM_COORD_ENTRIES; e++) {
      version_t *v = &c.table[n][e][0];
      v->from = INT64_MIN;
      v->upset = -1;
      c.nversions[n][e] = 1;
    }
  c.enable[0].from = INT64_MIN;
  c.nenable = 1;
  for (int k = 0; k < 2; k++) c.counter_clear[k] = c.counter_clear_lo[k] = INT64_MIN;
  c.status_clear = INT64_MIN;
  c.loaded = -1;
  c.done = INT64_MIN;
  c.last_crossing = INT64_MIN;
  for (int i = 0; i < CYCLES; i++) c.cycles_w[i] = INT64_MIN;
}

/* enable history */

static uint32_t enable_at(int64_t w) {
  int lo = 0, hi = c.nenable - 1;
  while (lo < hi) {
    int mid = (lo + hi + 1) / 2;
    if (c.enable[mid].from <= w)
      lo = mid;
    else
      hi = mid - 1;
  }
  return c.enable[lo].mask;
}

uint32_t sm_coord_enabled(int64_t w) { return enable_at(w); }

static void enable_set(uint32_t mask, int64_t w) {
  mask &= 0xFFFFu;
  if (w <= c.done && mask != enable_at(w))
    lose_track(w, "a COORD_ENABLE change reported after its crossing was followed");
  if (c.enable[c.nenable - 1].from > w) {
    failc("COORD_ENABLE in crossing %lld given after one in crossing %lld", (long long)w,
          (long long)c.enable[c.nenable - 1].from);
    return;
  }
  if (c.enable[c.nenable - 1].from == w) {
    c.enable[c.nenable - 1].mask = mask;
    return;
  }
  if (c.nenable == ENABLES) {
    failc("more than %d COORD_ENABLE changes", ENABLES);
    return;
  }
  c.enable[c.nenable].from = w;
  c.enable[c.nenable].mask = mask;
  c.nenable++;
}

/* the next crossing from w on in which table n is enabled, and the last of that enabled span */
static int64_t span_start(int n, int64_t w) {
  for (;;) {
    if ((enable_at(w) >> n) & 1) return w;
    int64_t next = NEVER;
    for (int i = 0; i < c.nenable; i++)
      if (c.enable[i].from > w) {
        next = c.enable[i].from;
        break;
      }
    if (next == NEVER) return NEVER;
    w = next;
  }
}

static int64_t span_end(int n, int64_t w) {
  for (int i = 0; i < c.nenable; i++)
    if (c.enable[i].from > w && !((c.enable[i].mask >> n) & 1)) return c.enable[i].from - 1;
  return NEVER;
}

static uint32_t enable_union(int64_t lo, int64_t hi) {
  uint32_t mask = enable_at(lo);
  for (int i = 0; i < c.nenable; i++)
    if (c.enable[i].from > lo && c.enable[i].from <= hi) mask |= c.enable[i].mask;
  return mask;
}

static int accesses_between(int64_t lo, int64_t hi) {
  int count = 0;
  for (int i = 0; i < c.naccess; i++)
    if (c.access[i] >= lo && c.access[i] <= hi) count++;
  return count;
}

static void access_add(int64_t w, int next) {
  for (int i = c.naccess - 1; i >= 0 && c.access[i] >= w - 2; i--)
    if (c.access[i] == w && c.access_next[i] == next) return;
  if (c.naccess == ACCESSES) {
    lose_track(w, "too many slow-control accesses");
    return;
  }
  if (w <= c.done) lose_track(w, "a slow-control access reported after its crossing was followed");
  c.access[c.naccess] = w;
  c.access_next[c.naccess] = (uint8_t)next;
  c.naccess++;
}

static void access_note(int64_t w) { access_add(w, 0); }

static int access_at(int64_t w, int next) {
  for (int i = c.naccess - 1; i >= 0 && c.access[i] >= w - 2; i--)
    if (c.access[i] == w && c.access_next[i] == next) return 1;
  return 0;
}

/* table versions */

static version_t *version_at(int link, int entry, int64_t w) {
  version_t *list = c.table[link][entry];
  for (int i = c.nversions[link][entry] - 1; i >= 0; i--)
    if (list[i].from <= w) return &list[i];
  return NULL;
}

static version_t *version_add(int link, int entry, int64_t w) {
  version_t *list = c.table[link][entry];
  int count = c.nversions[link][entry];
  if (list[count - 1].from > w) {
    failc("table %d entry %d changed in crossing %lld after a change in crossing %lld", link, entry, (long long)w,
          (long long)list[count - 1].from);
    w = list[count - 1].from;
  }
  if (list[count - 1].from == w) return &list[count - 1];
  version_t last = list[count - 1];
  if (count == VERSIONS) {
    memmove(list, list + 1, sizeof(version_t) * (VERSIONS - 1));
    count--;
  }
  list[count] = last;
  list[count].from = w;
  c.nversions[link][entry] = count + 1;
  return &list[count];
}

/* the scrubber read by read */

static int cycles_of(int64_t w) {
  int i = (int)(((w % CYCLES) + CYCLES) % CYCLES);
  return c.cycles_w[i] == w ? c.cycles[i] : -1;
}

static void write_back(int64_t w) {
  upset_t *u = &c.upset[c.pending_upset];
  c.pending = 0;
  /* a slow-control write of the entry since the read cancels it */
  if (u->cancel != NEVER && u->cancel <= w) return;
  u->written_back_at = w;
}

static void scrub_advance(int *table, int *entry) {
  if (++*table == SM_LINKS) {
    *table = 0;
    *entry = (*entry + 1) % SM_COORD_ENTRIES;
  }
}

static void scrub_read(int64_t w, uint32_t mask) {
  while (!((mask >> c.scrub_table) & 1)) scrub_advance(&c.scrub_table, &c.scrub_entry);
  int link = c.scrub_table, entry = c.scrub_entry;
  scrub_advance(&c.scrub_table, &c.scrub_entry);

  const version_t *v = version_at(link, entry, w);
  if (!v || !v->written) {
    lose_track(w, "an enabled table holds an entry never written");
    return;
  }
  if (v->upset < 0) return;
  upset_t *u = &c.upset[v->upset];
  if (u->written_back_at != NEVER && u->written_back_at < w) return;
  if (u->optional) {
    lose_track(w, "an upset that a visit before the core reset may have rewritten");
    return;
  }
  int errors = popcount(v->flips);
  if (errors > 2) {
    lose_track(w, "an entry with more than two flipped bits");
    return;
  }
  if (errors == 0) return;
  if (u->read_at == NEVER) u->read_at = w;
  c.pending = 1;
  c.pending_upset = v->upset;
}

static void scrub_crossing(int64_t w) {
  int cycles = cycles_of(w);
  uint32_t mask = enable_at(w);
  if (cycles < 0) {
    if (mask || c.pending) lose_track(w, "the crossing's cycles are not known");
    return;
  }
  if (cycles == 0) return;

  /* one free edge, a stretched crossing too, because its middle cycle ends with the row edge */
  if (access_at(w, 0) || access_at(w - 1, 1)) return;
  if (c.pending)
    write_back(w);
  else if (mask)
    scrub_read(w, mask);
}

/* The read at the free edge of crossing w as the stimulus known now gives it, with every crossing not
   yet reported taken as two cycles long; 0 when that edge makes no scrubber read or the scrubber is not
   followed. The state is copied, so nothing is followed further. */
int sm_coord_scrub_predict(int64_t w, int *link, int *entry) {
  *link = *entry = -1;
  if (!c.exact || w <= c.done) return 0;
  int table = c.scrub_table, position = c.scrub_entry, pending = c.pending;
  for (int64_t x = c.done + 1; x <= w; x++) {
    int cycles = x <= c.last_crossing ? cycles_of(x) : 2;
    if (cycles < 0) return 0;
    if (cycles == 0 || access_at(x, 0) || access_at(x - 1, 1)) continue;
    if (pending) {
      pending = 0;
      continue;
    }
    uint32_t mask = enable_at(x);
    if (!mask) continue;
    while (!((mask >> table) & 1)) scrub_advance(&table, &position);
    int read_table = table, read_entry = position;
    scrub_advance(&table, &position);
    if (x == w) {
      *link = read_table;
      *entry = read_entry;
      return 1;
    }
    const version_t *v = version_at(read_table, read_entry, x);
    if (!v || !v->written || v->upset < 0) continue;
    const upset_t *u = &c.upset[v->upset];
    int errors = popcount(v->flips);
    if ((u->written_back_at == NEVER || u->written_back_at >= x) && errors >= 1 && errors <= 2) pending = 1;
  }
  return 0;
}

/* Crossings are followed up to w, and never into the last crossing reported, whose stimulus can still
   come. */
static void scrub_run(int64_t w) {
  if (!c.exact) return;
  if (w > c.last_crossing - 1) w = c.last_crossing - 1;
  while (c.exact && c.done < w) scrub_crossing(++c.done);
}

static int scrub_known(int64_t w) {
  scrub_run(w);
  return c.exact && c.done >= w;
}

void smc_crossing(int64_t w, int cycles, int in_reset) {
  int i = (int)(((w % CYCLES) + CYCLES) % CYCLES);
  c.cycles_w[i] = w;
  c.cycles[i] = in_reset ? 0 : cycles > 0 ? cycles : -1;
  c.last_crossing = w;
  scrub_run(w - SCRUB_LAG);
}

/* scrubber visits of one upset */

/* The visit falls in a span in which the table is enabled, at or after the upset and before a write
   that replaces the word. It is certain once a span has lasted the bound of one pass. */
static void visit_window(const upset_t *u, int64_t w, int64_t *first, int64_t *certain) {
  int known = scrub_known(w);
  if (u->read_at != NEVER && u->read_at <= w) {
    *first = *certain = u->read_at;
    return;
  }
  if (known) {
    *first = *certain = NEVER;
    return;
  }
  if (c.exact && c.done == w - 1) {
    int open = ((enable_at(w) >> u->link) & 1) && u->from <= w && (u->cancel == NEVER || u->cancel > w);
    *first = open ? w : NEVER;
    *certain = NEVER;
    return;
  }
  int64_t limit = u->cancel == NEVER ? w : (u->cancel - 1 < w ? u->cancel - 1 : w);
  *first = NEVER;
  *certain = NEVER;
  int64_t x = u->from;
  while (x <= limit) {
    int64_t s = span_start(u->link, x);
    if (s == NEVER || s > limit) break;
    if (*first == NEVER) *first = s;
    int64_t e = span_end(u->link, s);
    int64_t top = e < limit ? e : limit;
    /* the bound grows with the tables and accesses it covers, so it is taken to its least fixed point */
    int64_t due = s + sm_coord_scrub_bound(s, s) - 1;
    while (due <= top) {
      int64_t next = s + sm_coord_scrub_bound(s, due) - 1;
      if (next == due) break;
      due = next;
    }
    if (due <= top) {
      *certain = due;
      return;
    }
    if (e == NEVER) break;
    x = e + 1;
  }
}

int64_t sm_coord_scrub_bound(int64_t w_from, int64_t w_to) {
  if (w_to < w_from) w_to = w_from;
  int tables = popcount(enable_union(w_from, w_to));
  if (tables == 0) tables = 1;
  int write_backs = 0;
  for (int i = 0; i < c.nupset; i++) {
    const upset_t *u = &c.upset[i];
    if (u->errors == 1 && u->from <= w_to && (u->cancel == NEVER || u->cancel >= w_from)) write_backs++;
  }
  return (int64_t)SM_COORD_ENTRIES * tables + accesses_between(w_from, w_to) + write_backs + SCRUB_MARGIN;
}

/* an enabled crossing of the upset's window inside lo to hi */
static int visit_possible(const upset_t *u, int64_t lo, int64_t hi, int64_t first, int64_t certain) {
  if (first == NEVER) return 0;
  if (certain != NEVER && certain < hi) hi = certain;
  if (u->cancel != NEVER && u->cancel - 1 < hi) hi = u->cancel - 1;
  if (lo < first) lo = first;
  if (lo > hi) return 0;
  int64_t s = span_start(u->link, lo);
  return s != NEVER && s <= hi;
}

/* 1 when the scrubber has rewritten the word before crossing w, 0 when it has not, -1 when it may have */
static int rewritten(const upset_t *u, int64_t w) {
  int known = scrub_known(w - 1);
  if (u->written_back_at != NEVER) return u->written_back_at < w;
  if (u->read_at != NEVER && known) return 0;
  int64_t first, certain;
  visit_window(u, w - 1, &first, &certain);
  if (certain != NEVER && certain + WRITE_BACK_REACH < w) return 1;
  if (first == NEVER && !u->optional) return 0;
  return -1;
}

/* stimulus */

void sm_coord_enable(uint32_t mask, int64_t w) { enable_set(mask, w); }

void sm_coord_write(int link, int entry, uint32_t angle, int64_t w) {
  if (!valid_entry(link, entry)) {
    failc("COORD_DATA write to table %d entry %d", link, entry);
    return;
  }
  if (w <= c.done && ((enable_at(w) >> link) & 1))
    lose_track(w, "a table entry written after its crossing was followed");
  version_t *v = version_at(link, entry, w);
  if (v && v->upset >= 0) {
    upset_t *u = &c.upset[v->upset];
    if (u->cancel == NEVER && u->from <= w) u->cancel = w;
  }
  v = version_add(link, entry, w);
  v->angle = (uint16_t)(angle & SM_ANGLE_RESERVED);
  v->written = 1;
  v->flips = 0;
  v->upset = -1;
}

void sm_coord_upset(int link, int entry, uint32_t flips, int64_t w) {
  flips &= SM_COORD_WORD_MASK;
  if (!valid_entry(link, entry) || !flips) return;
  if (w <= c.done) lose_track(w, "an upset reported after its crossing was followed");
  version_t *old = version_at(link, entry, w);
  version_t now = *old;
  if (now.upset >= 0) {
    /* a visit may have rewritten the word, so its contents are known only if it certainly did or
       certainly did not */
    upset_t *u = &c.upset[now.upset];
    int done = rewritten(u, w);
    /* a write-back still pending would write over the new upset */
    if (done == 0 && u->read_at != NEVER && u->read_at < w) done = -1;
    if (done == 1) {
      if (u->errors >= 2) now.angle = (uint16_t)SM_ANGLE_RESERVED;
      now.flips = 0;
      now.upset = -1;
    } else if (done < 0) {
      failc("upset of table %d entry %d in crossing %lld while the scrubber may be rewriting its earlier upset", link,
            entry, (long long)w);
      now.written = 0;
      now.upset = -1;
    }
  }
  uint32_t total = now.flips ^ flips;
  int errors = popcount(total);
  version_t *v = version_add(link, entry, w);
  *v = now;
  v->from = w;
  v->flips = total;
  if (now.upset >= 0) {
    upset_t *u = &c.upset[now.upset];
    u->flips = total;
    u->errors = errors;
    if (errors == 0) {
      u->cancel = w;
      v->upset = -1;
    }
    if (errors > 2) failc("table %d entry %d holds %d flipped bits, which the model does not predict", link, entry,
                          errors);
    return;
  }
  if (errors > 2) {
    failc("table %d entry %d holds %d flipped bits, which the model does not predict", link, entry, errors);
    v->written = 0;
    return;
  }
  if (c.nupset == UPSETS) {
    failc("more than %d table upsets", UPSETS);
    v->written = 0;
    return;
  }
  upset_t *u = &c.upset[c.nupset];
  memset(u, 0, sizeof *u);
  u->link = link;
  u->entry = entry;
  u->errors = errors;
  u->flips = total;
  u->from = w;
  u->cancel = NEVER;
  u->read_at = NEVER;
  u->written_back_at = NEVER;
  v->upset = c.nupset++;
}

static void counter_clear(int kind, int64_t w_lo, int64_t w_hi) {
  c.counter_clear_lo[kind] = w_lo;
  c.counter_clear[kind] = w_hi;
}

/* A core reset drops the pending write-back, so an upset whose visit may have come before the reset is
   split in two: the visits before the reset, and an optional one after it, which counts again. */
void smc_core_reset(int64_t w) {
  int count = c.nupset;
  for (int i = 0; i < count; i++) {
    upset_t *u = &c.upset[i];
    if (u->cancel != NEVER && u->cancel <= w) continue;
    int done = rewritten(u, w);
    if (done == 1 || (done == 0 && u->read_at == NEVER)) continue;
    if (c.nupset == UPSETS) {
      failc("more than %d table upsets", UPSETS);
      break;
    }
    upset_t *after = &c.upset[c.nupset];
    *after = *u;
    after->from = w;
    after->optional = done < 0;
    after->read_at = NEVER;
    after->written_back_at = NEVER;
    u->cancel = w;
    version_t *v = &c.table[u->link][u->entry][c.nversions[u->link][u->entry] - 1];
    if (v->upset == i) v->upset = c.nupset;
    c.nupset++;
  }
  enable_set(0, w);
  c.status_clear = w;
  c.settled = 0;
  counter_clear(0, w, w);
  counter_clear(1, w, w);
  c.addr_reg = 0;
  c.loaded = -1;
  c.exact = 1;
  c.done = w;
  c.scrub_table = 0;
  c.scrub_entry = 0;
  c.pending = 0;
}

void sm_coord_counters_clear(int64_t w) {
  counter_clear(0, w, w);
  counter_clear(1, w, w);
}

void sm_coord_status_clear(int64_t w) {
  c.status_clear = w;
  c.settled = 0;
}

/* the path */

int sm_coord_angle(int64_t w, int link, int entry, uint32_t *angle) {
  *angle = 0;
  if (!valid_entry(link, entry)) return 0;
  const version_t *v = version_at(link, entry, w);
  if (!v || !v->written) return 0;
  int errors = popcount(v->flips);
  if (errors > 2) return 0;
  *angle = errors == 2 ? SM_ANGLE_RESERVED : v->angle;
  return 1;
}

uint32_t sm_coord_slot_stub(int64_t w, int link, uint32_t stub, uint32_t *known) {
  *known = 0xFFFFFFFFu;
  if (link < 0 || link >= SM_LINKS || !((enable_at(w) >> link) & 1)) return stub | 0x80000000u;
  int entry = (int)((((stub >> 16) & 0x7F) << 1) | ((stub >> 14) & 1));
  uint32_t angle;
  if (!sm_coord_angle(w, link, entry, &angle)) *known &= ~(SM_ANGLE_RESERVED << 14);
  return (stub & 0x40000000u) | (((stub >> 23) & 0xF) << 26) | (angle << 14) | (stub & 0x3FFF);
}

/* read-back */

int sm_coord_read(int link, int entry, int64_t w, uint32_t *data, int *double_error, uint32_t *data_alt,
                  int *double_alt) {
  *data = *data_alt = 0;
  *double_error = *double_alt = 0;
  if (!valid_entry(link, entry)) return 0;
  const version_t *v = version_at(link, entry, w);
  if (!v || !v->written) return 0;
  int errors = popcount(v->flips);
  if (errors > 2) return 0;
  *data = *data_alt = v->angle;
  if (errors < 2) return 1;

  /* a double error reads as stored until the scrubber has written the reserved angle over it */
  *data = (v->angle ^ v->flips) & SM_ANGLE_RESERVED;
  *double_error = 1;
  *data_alt = SM_ANGLE_RESERVED;
  *double_alt = 0;
  if (v->upset < 0) return 1;
  int done = rewritten(&c.upset[v->upset], w);
  if (done == 1) {
    *data = *data_alt;
    *double_error = 0;
  } else if (done == 0) {
    *data_alt = *data;
    *double_alt = 1;
  }
  return done < 0 ? 2 : 1;
}

static int check_read(int link, int entry, int64_t w, uint32_t data, int double_error) {
  uint32_t expect, expect_alt;
  int flag, flag_alt;
  int outcome = sm_coord_read(link, entry, w, &expect, &flag, &expect_alt, &flag_alt);
  if (outcome == 0) {
    failc("read of table %d entry %d in crossing %lld: the model does not know the entry", link, entry, (long long)w);
    return 1;
  }
  data &= SM_ANGLE_RESERVED;
  double_error = double_error != 0;
  if ((data == expect && double_error == flag) || (data == expect_alt && double_error == flag_alt)) {
    sm_pass();
    return 0;
  }
  if (outcome == 2)
    failc("read of table %d entry %d in crossing %lld: %03x with bit 30 %d, model %03x with %d or %03x with %d", link,
          entry, (long long)w, data, double_error, expect, flag, expect_alt, flag_alt);
  else
    failc("read of table %d entry %d in crossing %lld: %03x with bit 30 %d, model %03x with %d", link, entry,
          (long long)w, data, double_error, expect, flag);
  return 1;
}

int sm_coord_check_read(int link, int entry, int64_t w, uint32_t data, int double_error) {
  access_note(w);
  return check_read(link, entry, w, data, double_error);
}

/* counters */

void sm_coord_counts(int64_t w, int *corrected_min, int *corrected_max, int *uncorrectable_min,
                     int *uncorrectable_max) {
  int count_min[2] = {0, 0}, count_max[2] = {0, 0};
  for (int i = 0; i < c.nupset; i++) {
    const upset_t *u = &c.upset[i];
    if (u->errors < 1 || u->errors > 2) continue;
    int kind = u->errors - 1;
    /* A clear in crossing S keeps the events signalled from S + 1 on. A visit in S can be signalled in
       S or S + 1, and one at the end of w can reach the counter after a read in w. */
    int64_t first, certain;
    visit_window(u, w, &first, &certain);
    if (visit_possible(u, c.counter_clear_lo[kind], w, first, certain)) count_max[kind]++;
    if (certain != NEVER && certain <= w - COUNT_REACH && first > c.counter_clear[kind] &&
        (!u->optional || u->read_at != NEVER))
      count_min[kind]++;
  }
  for (int k = 0; k < 2; k++) {
    if (count_min[k] > COUNTER_MAX) count_min[k] = COUNTER_MAX;
    if (count_max[k] > COUNTER_MAX) count_max[k] = COUNTER_MAX;
  }
  *corrected_min = count_min[0];
  *corrected_max = count_max[0];
  *uncorrectable_min = count_min[1];
  *uncorrectable_max = count_max[1];
}

/* COORD_STATUS */

static uint32_t status_value(const upset_t *u) {
  return 0x80000000u | ((uint32_t)u->link << 8) | (uint32_t)u->entry;
}

/* A double error can be the one latched when it can be read in the crossing of the clear or later with
   every other double error read before that crossing or no earlier than it. Scrub order inside a
   crossing and the scrubber's position are not followed, so the set can hold several entries. The
   value 0 stands for nothing latched. */
int sm_coord_status_candidates(int64_t w) {
  c.ncandidate = 0;
  if (c.settled) {
    c.candidate[c.ncandidate++] = c.settled_status;
    return c.ncandidate;
  }
  int64_t clear = c.status_clear;
  int64_t after = clear == INT64_MIN ? INT64_MIN : clear - 1;
  if (clear == INT64_MIN) clear = INT64_MIN + 1;
  int64_t first[UPSETS], certain[UPSETS];
  int doubles = 0;
  for (int i = 0; i < c.nupset; i++) {
    first[i] = certain[i] = NEVER;
    if (c.upset[i].errors != 2) continue;
    visit_window(&c.upset[i], w, &first[i], &certain[i]);
    doubles++;
  }
  if (!doubles) {
    c.candidate[c.ncandidate++] = 0;
    return c.ncandidate;
  }

  int none = 1;
  for (int i = 0; i < c.nupset; i++) {
    const upset_t *u = &c.upset[i];
    if (u->errors != 2) continue;
    int before = first[i] != NEVER && first[i] <= after;
    int later = certain[i] == NEVER || certain[i] > w - COUNT_REACH || u->optional;
    if (!before && !later) none = 0;
  }
  if (none) c.candidate[c.ncandidate++] = 0;

  for (int i = 0; i < c.nupset && c.ncandidate < CANDIDATES; i++) {
    const upset_t *u = &c.upset[i];
    if (u->errors != 2 || !visit_possible(u, clear, w, first[i], certain[i])) continue;
    int64_t at = first[i] >= clear ? first[i] : span_start(u->link, clear);
    int fits = 1;
    for (int j = 0; j < c.nupset && fits; j++) {
      if (j == i || c.upset[j].errors != 2) continue;
      if (first[j] == NEVER || first[j] > w) continue;
      int before = first[j] <= after;
      int later = certain[j] == NEVER || certain[j] >= at || certain[j] > w - COUNT_REACH || c.upset[j].optional;
      if (!before && !later) fits = 0;
    }
    if (!fits) continue;
    uint32_t value = status_value(u);
    int seen = 0;
    for (int k = 0; k < c.ncandidate; k++)
      if (c.candidate[k] == value) seen = 1;
    if (!seen) c.candidate[c.ncandidate++] = value;
  }
  return c.ncandidate;
}

uint32_t sm_coord_status_candidate(int index) {
  return index >= 0 && index < c.ncandidate ? c.candidate[index] : 0xFFFFFFFFu;
}

/* tables enabled since the last counter clear whose every entry the model does not know */
static uint32_t unknown_tables(int64_t w) {
  int64_t lo = c.counter_clear[0];
  if (c.counter_clear[1] < lo) lo = c.counter_clear[1];
  if (c.status_clear < lo) lo = c.status_clear;
  if (lo == INT64_MIN) lo = c.enable[0].from;
  uint32_t mask = 0;
  for (int i = 0; i < c.nenable; i++) {
    int64_t from = c.enable[i].from > lo ? c.enable[i].from : lo;
    int64_t to = i + 1 < c.nenable ? c.enable[i + 1].from - 1 : w;
    if (to > w) to = w;
    if (from > to) continue;
    for (int n = 0; n < SM_LINKS; n++) {
      if (!((c.enable[i].mask >> n) & 1) || ((mask >> n) & 1)) continue;
      for (int e = 0; e < SM_COORD_ENTRIES; e++) {
        const version_t *v = version_at(n, e, from);
        if (!v || !v->written) {
          mask |= 1u << n;
          break;
        }
      }
    }
  }
  return mask;
}

int sm_coord_check(int64_t w, uint32_t corrected, uint32_t uncorrectable, uint32_t status) {
  int fails = 0;
  uint32_t unknown = unknown_tables(w);
  if (unknown) {
    failc("crossing %lld: tables %04x were scrubbed with entries the model does not know, so the table counters "
          "and COORD_STATUS are not predicted",
          (long long)w, unknown);
    return 1;
  }
  int cmin, cmax, umin, umax;
  sm_coord_counts(w, &cmin, &cmax, &umin, &umax);
  if ((int)corrected < cmin || (int)corrected > cmax) {
    failc("crossing %lld: counter 194 reads %u, model %d to %d", (long long)w, corrected, cmin, cmax);
    fails++;
  }
  if ((int)uncorrectable < umin || (int)uncorrectable > umax) {
    failc("crossing %lld: counter 195 reads %u, model %d to %d", (long long)w, uncorrectable, umin, umax);
    fails++;
  }

  int count = sm_coord_status_candidates(w);
  int match = -1;
  for (int k = 0; k < count; k++)
    if (status == c.candidate[k]) match = k;
  if (match < 0) {
    char buf[400];
    int p = snprintf(buf, sizeof buf, "crossing %lld: COORD_STATUS %08x, model", (long long)w, status);
    for (int k = 0; k < count && p < (int)sizeof buf - 12; k++)
      p += snprintf(buf + p, sizeof buf - (size_t)p, " %08x", c.candidate[k]);
    failc("%s", buf);
    fails++;
  } else if ((status >> 31) && !c.settled) {
    c.settled = 1;
    c.settled_status = status & 0x80000FFFu;
    if (count > 1)
      printf("[model] COORD_STATUS settled to %08x out of %d candidates in crossing %lld\n", c.settled_status, count,
             (long long)w);
  }
  if (!fails) sm_pass();
  return fails;
}

/* register path */

static int addr_table(void) { return (int)((c.addr_reg & SEY_COORD_TABLE_MASK) >> SEY_COORD_TABLE_SHIFT); }
static int addr_entry(void) { return (int)((c.addr_reg & SEY_COORD_ENTRY_MASK) >> SEY_COORD_ENTRY_SHIFT); }

static void load_entry(int64_t w) {
  c.loaded = 1;
  c.load_link = addr_table();
  c.load_entry = addr_entry();
  c.load_w = w;
}

/* The read after a write in S takes the free edge of S + 1, also when S is stretched. The read after a read
   of COORD_DATA takes the first free edge after the first byte is sent, which the testbench does not
   place to the edge, so the scrubber is no longer followed when it could have used that edge. */
static int auto_increment(int64_t w, int after_write) {
  if (!(c.addr_reg & SEY_COORD_AUTO_INCREMENT)) return 0;
  c.addr_reg = SEY_COORD_AUTO_INCREMENT | ((c.addr_reg + 1) & COORD_INDEX_MASK);
  if (after_write) {
    access_add(w, 1);
    load_entry(w + 1);
    return 1;
  }
  scrub_run(w - 1);
  if (enable_at(w) || enable_at(w + 1) || c.pending) lose_track(w, "a COORD_DATA read with the scrubber running");
  access_add(w, 0);
  load_entry(w + 1);
  return 1;
}

void smc_reg_write(int addr, uint32_t value, int64_t w_lo, int64_t w_hi) {
  if (w_hi < w_lo) w_hi = w_lo;
  if (addr == SEY_REG_COUNTER_CLEAR) {
    if ((value & SEY_COUNTER_INDEX_MASK) == COUNTER_CORRECTED) counter_clear(0, w_lo, w_hi);
    if ((value & SEY_COUNTER_INDEX_MASK) == COUNTER_UNCORRECTABLE) counter_clear(1, w_lo, w_hi);
    return;
  }
  if (addr == SEY_REG_COMMAND) {
    if (value & SEY_COMMAND_CLEAR_COUNTERS) {
      counter_clear(0, w_lo, w_hi);
      counter_clear(1, w_lo, w_hi);
    }
    return;
  }
  if (addr != SEY_REG_COORD_ENABLE && addr != SEY_REG_COORD_ADDR && addr != SEY_REG_COORD_DATA &&
      addr != SEY_REG_COORD_STATUS)
    return;
  if (w_hi != w_lo) {
    failc("write of register %02x known only within crossings %lld..%lld, which the table model does not take", addr,
          (long long)w_lo, (long long)w_hi);
    return;
  }
  int64_t w = w_lo;
  switch (addr) {
    case SEY_REG_COORD_ENABLE:
      enable_set(value, w);
      break;
    case SEY_REG_COORD_ADDR:
      c.addr_reg = value & (SEY_COORD_AUTO_INCREMENT | COORD_INDEX_MASK);
      access_note(w);
      load_entry(w);
      break;
    case SEY_REG_COORD_DATA:
      access_note(w);
      sm_coord_write(addr_table(), addr_entry(), value, w);
      c.loaded = 0;
      c.written_data = value & SM_ANGLE_RESERVED;
      auto_increment(w, 1);
      break;
    default:
      if (value & SEY_COORD_STATUS_LATCHED) sm_coord_status_clear(w);
      break;
  }
}

void sm_coord_data_read(int64_t w) { auto_increment(w, 0); }

uint32_t sm_coord_addr_reg(void) { return c.addr_reg; }

int sm_coord_check_regs(uint32_t addr_value, uint32_t data_value) {
  int fails = 0;
  if ((addr_value & (SEY_COORD_AUTO_INCREMENT | COORD_INDEX_MASK)) != c.addr_reg) {
    failc("COORD_ADDR %08x, model %08x", addr_value, c.addr_reg);
    fails++;
  }
  int flag = (addr_value & SEY_COORD_READ_ERROR) != 0;
  if (c.loaded < 0) {
    if ((data_value & SM_ANGLE_RESERVED) || flag) {
      failc("COORD_DATA %08x and COORD_ADDR bit 30 %d with no entry read since the core reset", data_value, flag);
      fails++;
    }
  } else if (c.loaded == 0) {
    if ((data_value & SM_ANGLE_RESERVED) != c.written_data || flag) {
      failc("COORD_DATA %08x and COORD_ADDR bit 30 %d after a write of %03x", data_value, flag, c.written_data);
      fails++;
    }
  } else {
    fails += check_read(c.load_link, c.load_entry, c.load_w, data_value, flag);
    return fails;
  }
  if (!fails) sm_pass();
  return fails;
}
