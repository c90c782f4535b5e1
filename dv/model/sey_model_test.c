#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sey_model.h"
#include "sey_model_rx.h"
#include "sey_model_pattern.h"
#include "sey_model_seu.h"
#include "sey_model_prbs.h"
#include "sey_model_spy.h"
#include "sey_roc_regs.h"

#define ORBIT 3564
#define FIFO 2
#define CROSSING_PS 25000

static int passed, failed;

static void expect(int cond, const char *what) {
  if (cond) {
    passed++;
  } else {
    failed++;
    printf("FAIL: %s\n", what);
  }
}

/* bitwise CRC-32, independent of zlib */
static uint32_t crc_bitwise(const uint32_t *w, int n) {
  uint32_t c = 0xFFFFFFFFu;
  for (int i = 0; i < n; i++)
    for (int b = 0; b < 4; b++) {
      c ^= (w[i] >> (8 * b)) & 0xFF;
      for (int k = 0; k < 8; k++) c = (c >> 1) ^ (0xEDB88320u & (0u - (c & 1)));
    }
  return ~c;
}

static uint32_t rng = 12345;
static uint32_t rnd(void) {
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
}

static void test_fcmd(void) {
  int bad = 0;
  for (int d = 0; d < 16; d++) {
    uint8_t b = sm_fcmd_encode(d >> 3, d & 7);
    sm_fcmd_t r = sm_fcmd_decode(b);
    if (!r.valid || r.corrected || r.l1a != (d >> 3) || r.code != (d & 7)) bad++;
    int par = 0;
    for (int i = 0; i < 8; i++) par ^= (b >> i) & 1;
    if (par) bad++;
    for (int i = 0; i < 8; i++) {
      r = sm_fcmd_decode((uint8_t)(b ^ (1u << i)));
      if (!r.valid || !r.corrected || r.l1a != (d >> 3) || r.code != (d & 7)) bad++;
      for (int j = i + 1; j < 8; j++) {
        r = sm_fcmd_decode((uint8_t)(b ^ (1u << i) ^ (1u << j)));
        if (r.valid) bad++;
      }
    }
  }
  expect(bad == 0, "fast command code: every single error corrected, every double error dropped");
  /* bit positions from the specification: d0 in bit 2, d1 in 4, d2 in 5, d3 in 6 */
  expect(sm_fcmd_encode(1, 0) == (uint8_t)((1 << 6) | (1 << 0) | (1 << 1) | (1 << 3)),
         "l1a alone sets d3 and parity bits p1 p2 p3, p0 clear");
}

static void test_crc(void) {
  uint32_t w[64];
  int bad = 0;
  for (int t = 0; t < 200; t++) {
    int n = 1 + (int)(rnd() % 64);
    for (int i = 0; i < n; i++) w[i] = rnd();
    if (sm_crc32_words(w, n) != crc_bitwise(w, n)) bad++;
  }
  expect(bad == 0, "zlib CRC-32 equals the bitwise IEEE 802.3 CRC over little-endian words");
}

/* a small system: 16 links, each with its own phase and BC0 offset */

static int off[SM_LINKS];
static uint32_t stubs[SM_LINKS][8192];
static int st_override[SM_LINKS][8192];
static int64_t w_now;
static int64_t bcr_w;
static int global_offset;
static int guard;
/* event-counter restarts since the last core reset, modulo 4, and the count a fragment is built with
   (-1 for the count now) */
static int restarts;
static int build_rc = -1;

static int64_t t_of(int64_t w) { return w * CROSSING_PS + 1000; }

static uint32_t make_stub(int k, int valid, int q, uint32_t payload) {
  return (1u << 31) | ((uint32_t)(k == 0) << 30) | ((uint32_t)(k & 3) << 28) | ((uint32_t)valid << 27) |
         ((uint32_t)q << 23) | (((payload >> 15) & 0x7F) << 16) | (payload & 0x7FFF);
}

static void push_links(int64_t w) {
  for (int n = 0; n < SM_LINKS; n++) {
    int64_t seq = w;
    int k = (int)(((seq - off[n]) % ORBIT + ORBIT) % ORBIT);
    uint32_t s = stubs[n][seq % 8192];
    if (!s) {
      s = make_stub(k, (int)(rnd() & 1), (int)(rnd() & 15), rnd() & 0x3FFFFF);
      stubs[n][seq % 8192] = s;
    }
    int st = st_override[n][seq % 8192];
    sm_link_push(n, seq, k, s, st, st, t_of(w) - 4000 - 300 * n);
  }
}

static void step(int l1a, int code) {
  if (code == 3 || code == 4) restarts = (restarts + 1) & 3;
  push_links(w_now);
  sm_crossing(w_now, t_of(w_now), 1, sm_fcmd_encode(l1a, code));
  w_now++;
}

/* the stub that row w holds for link n, and its status */
static int truth_status(int n, int64_t w, uint32_t *stub) {
  int p = (off[n] + FIFO) % ORBIT;
  int R = 0;
  for (int j = 0; j < SM_LINKS; j++) {
    int pj = (off[j] + FIFO) % ORBIT;
    if (pj > R) R = pj;
  }
  R += guard;
  int delay = R - p + global_offset;
  int64_t seq = w - delay - FIFO;
  *stub = stubs[n][seq % 8192];
  int st = st_override[n][seq % 8192];
  if (st) return SM_ST_ERRORED;
  return ((*stub >> 27) & 1) ? SM_ST_VALID : SM_ST_EMPTY;
}

static void handover(void) {
  uint32_t ls[SM_LINKS];
  int R = 0;
  for (int j = 0; j < SM_LINKS; j++) {
    int pj = (off[j] + FIFO) % ORBIT;
    if (pj > R) R = pj;
  }
  R += guard;
  for (int n = 0; n < SM_LINKS; n++) {
    int p = (off[n] + FIFO) % ORBIT;
    ls[n] = (uint32_t)(R - p) | (1u << 8) | ((uint32_t)p << 12);
  }
  /* arrival counter runs with the core crossing; bx was cleared at bcr_w */
  int ref_bx = (int)(((R - bcr_w) % ORBIT + ORBIT) % ORBIT);
  int f = sm_align(w_now, (uint32_t)R | ((uint32_t)ref_bx << 16), ls, 0, 0, 0);
  expect(f == 0, "hand-over of a consistent alignment passes its checks");
}

/* coordinate tables as the test loads them, and link words it places into single rows */
#define PLACED 16
static uint16_t coord_table[SM_LINKS][SM_COORD_ENTRIES];
static uint8_t coord_double[SM_LINKS][SM_COORD_ENTRIES];
static uint32_t coord_on;
static struct {
  int64_t w;
  int link;
  uint32_t stub;
} placed[PLACED];
static int nplaced;

static int stub_position(uint32_t stub) { return (int)((((stub >> 16) & 0x7F) << 1) | ((stub >> 14) & 1)); }

/* the slot stub of a link word: {0, BC0, quality, angle, stub 13:0} when converted, else bit 31 set */
static uint32_t coord_slot(int n, uint32_t stub) {
  if (!((coord_on >> n) & 1)) return stub | 0x80000000u;
  int e = stub_position(stub);
  uint32_t angle = coord_double[n][e] ? 0xFFFu : coord_table[n][e];
  return (stub & 0x40000000u) | ((stub & 0x07800000u) << 3) | (angle << 14) | (stub & 0x3FFFu);
}

static int row_status(int n, int64_t w, uint32_t *stub) {
  for (int i = 0; i < nplaced; i++)
    if (placed[i].w == w && placed[i].link == n) {
      *stub = placed[i].stub;
      return SM_ST_VALID;
    }
  return truth_status(n, w, stub);
}

/* the frame of row w, with one link left out of the row (-1 none) */
static int frame_for_row_except(int64_t w, uint32_t *fr, int except) {
  memset(fr, 0, 5 * sizeof(uint32_t));
  int used[SM_LINKS] = {0};
  int nslots = 0;
  for (int s = 0; s < 4; s++) {
    int best = -1, bq = -1;
    for (int n = 0; n < SM_LINKS; n++) {
      uint32_t st;
      if (n == except || used[n] || row_status(n, w, &st) != SM_ST_VALID) continue;
      int q = (int)((st >> 23) & 15);
      if (q > bq) {
        bq = q;
        best = n;
      }
    }
    if (best < 0) break;
    used[best] = 1;
    uint32_t st;
    row_status(best, w, &st);
    uint64_t slot = (1ull << 36) | ((uint64_t)best << 32) | coord_slot(best, st);
    for (int b = 0; b < 37; b++)
      if ((slot >> b) & 1) fr[(37 * s + b) / 32] |= 1u << ((37 * s + b) % 32);
    nslots++;
  }
  return nslots;
}

static int frame_for_row(int64_t w, uint32_t *fr) { return frame_for_row_except(w, fr, -1); }

/* ring: per row, links whose ring word is read with a double error */
static int build_ring_fragment(uint32_t evt, int bx, int64_t first_row, int N, int trunc, uint32_t masked,
                               const uint16_t *ring, uint32_t *f) {
  uint32_t err = 0, mask = masked;
  int count = 0, emitted = 0, trunced = 0, hit = 0, n = 3;
  for (int i = 0; i < N; i++) {
    uint32_t vp = 0, ep = 0, words[16];
    int nw = 0;
    for (int l = 0; l < SM_LINKS; l++) {
      uint32_t st;
      int s = truth_status(l, first_row + i, &st);
      if ((masked >> l) & 1) {
        s = SM_ST_MASKED;
        st = 0;
      }
      if (s == SM_ST_MASKED) mask |= 1u << l;
      if (s == SM_ST_ERRORED) err |= 1u << l;
      if (s == SM_ST_VALID || s == SM_ST_ERRORED) count++;
      if (ring && ((ring[i] >> l) & 1)) {
        s = SM_ST_ERRORED;
        hit = 1;
      }
      if (s == SM_ST_EMPTY || s == SM_ST_MASKED) continue;
      if (emitted >= trunc) {
        trunced = 1;
        vp |= 1u << l;
        ep |= 1u << l;
        continue;
      }
      emitted++;
      if (s == SM_ST_VALID) vp |= 1u << l;
      else ep |= 1u << l;
      words[nw++] = st;
    }
    f[n++] = (vp << 16) | ep;
    for (int j = 0; j < nw; j++) f[n++] = words[j];
  }
  uint32_t rc = (uint32_t)(build_rc >= 0 ? build_rc : restarts) << 6;
  uint32_t head_flags = (count > trunc ? 1u : 0u) | rc;
  uint32_t tail_flags = (trunced ? 1u : 0u) | (hit ? 0x20u : 0u) | rc;
  f[0] = 0xA0000000u | ((uint32_t)N << 24) | evt;
  f[1] = (err << 16) | (uint32_t)bx;
  f[2] = (mask << 16) | (head_flags << 8) | (uint32_t)count;
  f[n] = 0xE0000000u | (tail_flags << 20) | (uint32_t)(n + 2);
  n++;
  f[n] = crc_bitwise(f, n);
  return n + 1;
}

static int build_fragment(uint32_t evt, int bx, int64_t first_row, int N, int trunc, uint32_t masked, uint32_t *f) {
  return build_ring_fragment(evt, bx, first_row, N, trunc, masked, NULL, f);
}

static void reseal(uint32_t *f, int n) { f[n - 1] = crc_bitwise(f, n - 1); }

static int feed(const uint32_t *f, int n) {
  int fails = 0;
  for (int i = 0; i < n; i++) fails += sm_axis_word(f[i], i == n - 1, t_of(w_now));
  return fails;
}

static void start_system(void) {
  sm_init();
  guard = 0;
  for (int n = 0; n < SM_LINKS; n++) off[n] = 100 + (int)(rnd() % 50);
  w_now = 0;
  restarts = 0;
  sm_core_reset(0, 0);
  for (int i = 0; i < 10; i++) step(0, 0);
  sm_core_release(w_now);
  bcr_w = w_now;
  step(0, 2);
  for (int i = 0; i < 600; i++) step(0, 0);
  handover();
}

static void test_system(void) {
  start_system();

  /* frame of row w is due at the strobe edge of crossing w + 1 */
  int before = sm_failed();
  for (int i = 0; i < 50; i++) {
    step(0, 0);
    uint32_t fr[5];
    frame_for_row(w_now - 2, fr);
    sm_frame(t_of(w_now - 1), fr);
  }
  expect(sm_failed() == before, "frames equal the selection of the rows");
  before = sm_failed();
  sm_set_verbose(-1);
  {
    step(0, 0);
    uint32_t fr[5];
    int ns = frame_for_row(w_now - 2, fr);
    if (ns > 1) {
      /* swap two slots: must fail */
      fr[0] ^= 1u << 5;
      sm_frame(t_of(w_now - 1), fr);
      expect(sm_failed() > before, "a corrupted frame is reported");
    }
  }

  /* one accept, fragment built independently */
  int64_t T = w_now;
  int bx = (int)((T - bcr_w) % ORBIT);
  step(1, 0);
  for (int i = 0; i < SM_K + 3 + 1; i++) step(0, 0);
  uint32_t f[300];
  int n = build_fragment(0, bx, T + SM_K - 128, 3, 128, 0, f);
  before = sm_failed();
  int r = feed(f, n);
  expect(r == 0 && sm_failed() == before, "an independently built fragment matches");

  /* every single-bit corruption of a fragment is reported */
  int missed = 0;
  for (int trial = 0; trial < 64; trial++) {
    T = w_now;
    bx = (int)((T - bcr_w) % ORBIT);
    step(1, 0);
    for (int i = 0; i < SM_K + 3 + 1; i++) step(0, 0);
    n = build_fragment((uint32_t)(trial + 1), bx, T + SM_K - 128, 3, 128, 0, f);
    int wi = (int)(rnd() % (uint32_t)n), bi = (int)(rnd() % 32);
    f[wi] ^= 1u << bi;
    before = sm_failed();
    feed(f, n);
    if (sm_failed() == before) missed++;
  }
  expect(missed == 0, "every corrupted fragment is reported");
  sm_set_verbose(0);

  /* truncation at, below and above the limit */
  for (int lim = 1; lim <= 3; lim++) {
    int64_t T0 = w_now;
    int cnt = 0;
    for (int i = 0; i < 3; i++)
      for (int l = 0; l < SM_LINKS; l++) {
        uint32_t st;
        if (truth_status(l, T0 + SM_K - 128 + i, &st) != SM_ST_EMPTY) cnt++;
      }
    int limit = cnt - 2 + lim;
    sm_reg_write(SEY_REG_TRUNC_LIMIT, (uint32_t)limit, w_now, w_now);
    step(0, 0);
    T0 = w_now;
    bx = (int)((T0 - bcr_w) % ORBIT);
    step(1, 0);
    for (int i = 0; i < SM_K + 3 + 1; i++) step(0, 0);
    int lim2 = limit;
    n = build_fragment((uint32_t)(65 + lim - 1), bx, T0 + SM_K - 128, 3, lim2, 0, f);
    before = sm_failed();
    feed(f, n);
    expect(sm_failed() == before, "a truncated fragment at, below or above the limit matches");
  }
  sm_reg_write(SEY_REG_TRUNC_LIMIT, 128, w_now, w_now);
  step(0, 0);

  /* event-counter reset in the crossing of an accept: the accept carries 0 */
  T = w_now;
  bx = (int)((T - bcr_w) % ORBIT);
  step(1, 3);
  for (int i = 0; i < SM_K + 3 + 1; i++) step(0, 0);
  n = build_fragment(0, bx, T + SM_K - 128, 3, 128, 0, f);
  before = sm_failed();
  feed(f, n);
  expect(sm_failed() == before, "an accept with an event-counter reset carries event 0");

  /* consecutive errors take a link out of sync and mask it */
  int64_t wl = w_now;
  for (int i = 0; i < 8; i++) st_override[5][(wl + i) % 8192] = SM_RX_LOS;
  for (int i = 0; i < 200; i++) step(0, 0);
  expect(sm_link_state(5) == SM_LS_SEARCH, "eight errored crossings mask the link");

  /* a Resync arms the shadow registers; they apply after the last open window */
  sm_reg_write(SEY_REG_LATENCY_DEPTH, 200, w_now, w_now);
  step(0, 0);
  T = w_now;
  step(1, 0);
  step(0, 4);
  for (int i = 0; i < 10; i++) step(0, 0);
  int64_t ap = -1;
  sm_last_shadow_apply(&ap);
  expect(ap == T + SM_K + 3 + 1, "shadow applied in the crossing after the last window closes");
  expect(sm_active(SM_ACT_DEPTH) == 200, "new depth active");

  /* a new global offset reaches the aligned stream at the row two crossings after the application */
  sm_reg_write(SEY_REG_GLOBAL_OFFSET, 3, w_now, w_now);
  step(0, 0);
  step(0, 4);
  int64_t ap2 = ap;
  for (int i = 0; i < 10 && ap2 == ap; i++) {
    step(0, 0);
    sm_last_shadow_apply(&ap2);
  }
  expect(ap2 == w_now - 1 && sm_active(SM_ACT_OFFSET) == 3, "new offset applied");
  int a_old = sm_aligned_crossing(ap2 + 1);
  step(0, 0);
  expect(sm_aligned_crossing(ap2 + 1) == a_old, "the row after the application keeps the old delays");
  step(0, 0);
  expect(sm_aligned_crossing(ap2 + 2) == ((a_old + 1 - 3) % ORBIT + ORBIT) % ORBIT,
         "the row two crossings after the application comes through the new delays");

  /* a new orbit length: the row of the application crossing keeps the old delays, every link is masked
     in the next row, and the realign-all the new orbit starts takes over from the row after that */
  global_offset = 3;
  sm_reg_write(SEY_REG_ORBIT_LENGTH, 3000, w_now, w_now);
  step(0, 0);
  step(0, 4);
  int64_t ap3 = ap2;
  for (int i = 0; i < 10 && ap3 == ap2; i++) {
    step(0, 0);
    sm_last_shadow_apply(&ap3);
  }
  expect(ap3 == w_now - 1 && sm_active(SM_ACT_ORBIT) == 3000, "new orbit applied");
  step(0, 0);
  step(0, 0);
  expect(sm_aligned_crossing(ap3 + 2) < 0, "the row two crossings after the application waits for the realign-all");
  int wrong = 0;
  for (int l = 0; l < SM_LINKS; l++) {
    int st, ok;
    uint32_t stub, truth;
    if (l != 5 && (!sm_row_get(ap3, l, &st, &stub, &ok) || ok != SM_OK_EXACT || st != truth_status(l, ap3, &truth) ||
                   stub != truth))
      wrong++;
    if (!sm_row_get(ap3 + 1, l, &st, &stub, &ok) || ok != SM_OK_EXACT || st != SM_ST_MASKED) wrong++;
    if (l != 5 && (!sm_row_get(ap3 + 2, l, &st, &stub, &ok) || ok != SM_OK_MASKED)) wrong++;
  }
  expect(wrong == 0, "orbit application row through the old delays, every link masked in the rows after it");

  /* frames: the row of the application as sent, an empty frame for the next */
  before = sm_failed();
  sm_frame_relax(w_now - 4, w_now + 4);
  uint32_t fr[5];
  for (int64_t w = ap3 - 1; w <= ap3; w++) {
    frame_for_row(w, fr);
    sm_frame(t_of(w + 1), fr);
  }
  memset(fr, 0, sizeof fr);
  sm_frame(t_of(ap3 + 2), fr);
  expect(sm_failed() == before, "frames of the rows before, at and after the orbit application match");
  sm_set_verbose(-1);
  if (frame_for_row(ap3 + 1, fr) > 0) {
    sm_frame(t_of(ap3 + 2), fr);
    expect(sm_failed() > before, "stubs in the frame of the row after the orbit application are reported");
  }
  sm_set_verbose(0);

  /* the accept that held the shadow registers back, then a window over the rows before, at and after
     the orbit application, read with no marker sent since */
  global_offset = 0;
  build_rc = 1;
  n = build_fragment(1, (int)((T - bcr_w) % ORBIT), T + SM_K - 128, 3, 128, 1u << 5, f);
  build_rc = -1;
  global_offset = 3;
  before = sm_failed();
  feed(f, n);
  expect(sm_failed() == before, "the fragment of the accept before the Resync matches");
  T = ap3 - 1 + 200 - SM_K;
  while (w_now < T) step(0, 0);
  bx = (int)((T - bcr_w) % ORBIT);
  /* the links send their markers in crossings 100 to 149 of every 3564 */
  expect(T - bcr_w + 1 < 3000 && T + SM_K + 3 < ORBIT + 100,
         "the windows are read inside both orbits and before any marker");
  step(1, 0);
  step(1, 0);
  for (int i = 0; i < SM_K + 3 + 1; i++) step(0, 0);
  for (int k = 0; k < 2; k++) {
    /* the row after the application is written before the first row counted, so it is stale; the
       second window, one row later, is corrupted: its first counted row, masked, shown stale as well */
    n = 3;
    f[0] = 0xA0000000u | (3u << 24) | (uint32_t)k;
    f[1] = 0xFFFF0000u | (uint32_t)(bx + k);
    f[2] = (0x10u << 8) | 48u;
    for (int row = 0; row < 3; row++) {
      f[n++] = 0x0000FFFFu;
      for (int l = 0; l < SM_LINKS; l++) f[n++] = 0;
    }
    f[n] = 0xE0000000u | (0x10u << 20) | (uint32_t)(n + 2);
    n++;
    f[n] = crc_bitwise(f, n);
    n++;
    long exact_before = sm_stat(SM_STAT_FRAGMENTS_EXACT);
    before = sm_failed();
    if (k) sm_set_verbose(-1);
    feed(f, n);
    sm_set_verbose(0);
    if (k)
      expect(sm_failed() > before, "the first row counted after the orbit application shown stale is reported");
    else
      expect(sm_failed() == before && sm_stat(SM_STAT_FRAGMENTS_EXACT) == exact_before + 1,
             "three stale rows, the last the row after the orbit application, matched exactly");
  }
  sm_set_verbose(0);
}

/* a strobe moved one cycle late: four misplaced crossings, the fourth stretched to three cycles */
static void test_flywheel(void) {
  const int64_t cycle = CROSSING_PS / 2;
  const uint8_t idle = sm_fcmd_encode(0, 0);
  int64_t t = cycle / 2, w = 0;
  sm_init();
  sm_set_verbose(-1);
  sm_core_reset(0, 0);
  for (int i = 0; i < 4; i++, t += 2 * cycle) sm_crossing(w++, t, 1, idle);
  sm_core_release(w);
  for (int i = 0; i < 10; i++, t += 2 * cycle) sm_crossing(w++, t, 1, idle);
  int64_t w0 = w - 1, e0 = t - 2 * cycle;
  expect(sm_phase_edge(w0) == e0 && sm_phase_cycles(w0) == 2, "phase 0 on the strobe in steady state");

  t += cycle;
  for (int k = 1; k <= 3; k++, t += 2 * cycle) sm_crossing(w++, t, 1, idle);
  int before = sm_failed();
  sm_reg_write_sampled(SEY_REG_ALIGN_TIMEOUT, 0x4000, e0 + 8 * cycle);
  expect(sm_sampled_write_crossing() < 0, "a write sampled ahead of the last crossing reported waits");
  sm_crossing(w++, t, 1, idle);
  t += 2 * cycle;
  int bad = 0;
  for (int k = 1; k <= 4; k++)
    if (sm_phase_edge(w0 + k) != e0 + 2 * k * cycle || sm_phase_cycles(w0 + k) != (k == 4 ? 3 : 2)) bad++;
  expect(bad == 0, "the flywheel keeps its phase for four crossings and stretches the fourth");
  expect(sm_sampled_write_crossing() == w0 + 5, "a write sampled in the first cycle of the stretched crossing acts in the next");
  sm_reg_write_sampled(SEY_REG_ALIGN_TIMEOUT, 0x4000, e0 + 10 * cycle);
  expect(sm_sampled_write_crossing() == w0 + 5, "a write sampled in the added cycle acts in the next crossing");
  expect(sm_failed() == before, "writes in the stretched crossing accepted");
  sm_reg_write_sampled(SEY_REG_ALIGN_TIMEOUT, 0x4000, e0 + 7 * cycle);
  expect(sm_failed() == before + 1, "a write reported after its crossing has been followed is refused");
  sm_reg_write_sampled(SEY_REG_ALIGN_TIMEOUT, 0x4000, e0 + 11 * cycle);

  sm_crossing(w++, t, 1, idle);
  expect(sm_phase_edge(w0 + 5) == e0 + 11 * cycle && sm_phase_cycles(w0 + 5) == 2, "phase 0 on the strobe again");
  expect(sm_sampled_write_crossing() == w0 + 6, "a write sampled in the first cycle after the stretch acts a crossing later");
  t += 2 * cycle;
  sm_crossing(w++, t + cycle, 1, idle);
  t += 2 * cycle;
  sm_crossing(w++, t, 0, idle);
  t += 2 * cycle;
  for (int k = 0; k < 3; k++, t += 2 * cycle) sm_crossing(w++, t + cycle, 1, idle);
  bad = 0;
  for (int64_t v = w0 + 6; v < w; v++) bad += sm_phase_cycles(v) != 2;
  expect(bad == 0, "a crossing without a strobe ends a run of misplaced strobes");
}

static int64_t ring_accept(int limit, uint32_t *evt, int *bx) {
  sm_reg_write(SEY_REG_TRUNC_LIMIT, (uint32_t)limit, w_now, w_now);
  step(0, 0);
  int64_t T = w_now;
  *bx = (int)((T - bcr_w) % ORBIT);
  *evt = (uint32_t)sm_event_counter();
  step(1, 0);
  for (int i = 0; i < SM_K + 3 + 1; i++) step(0, 0);
  return T + SM_K - 128;
}

static int find_link(int64_t w, int status) {
  for (int l = 0; l < SM_LINKS; l++) {
    uint32_t st;
    if (truth_status(l, w, &st) == status) return l;
  }
  return -1;
}

static int feed_quiet(const uint32_t *f, int n) {
  int before = sm_failed();
  sm_set_verbose(-1);
  feed(f, n);
  sm_set_verbose(0);
  return sm_failed() > before;
}

/* ring double errors: headers 1 and 2 describe the rows as written, trailer 0 what was sent */
static void ring_cases(void) {
  uint32_t f[300], evt;
  uint16_t ring[3];
  int bx;

  /* a valid word read errored */
  int64_t first = ring_accept(128, &evt, &bx);
  int lv = find_link(first + 1, SM_ST_VALID);
  memset(ring, 0, sizeof ring);
  ring[1] = (uint16_t)(1u << lv);
  expect(lv >= 0 && sm_ring_error(first + 1, lv) == 1, "a ring error lands in the one window holding the row");
  expect(sm_ring_error(first - 50, 0) == 0, "a ring error outside every window lands nowhere");
  int n = build_ring_fragment(evt, bx, first, 3, 128, 0, ring, f);
  expect((f[n - 2] >> 20 & 0xFF) == 0x20 && (f[2] >> 8 & 0xFF) == 0, "ring-error flag in trailer 0 only");
  int before = sm_failed();
  feed(f, n);
  expect(sm_failed() == before, "a valid word read with a double error is sent errored, headers as written");

  /* an empty word read errored at a limit equal to the stub count: one word dropped */
  int64_t next = w_now + 1 + SM_K - 128;
  int cnt = 0;
  for (int i = 0; i < 3; i++)
    for (int l = 0; l < SM_LINKS; l++) {
      uint32_t st;
      if (truth_status(l, next + i, &st) != SM_ST_EMPTY) cnt++;
    }
  first = ring_accept(cnt, &evt, &bx);
  expect(first == next, "accept placed as planned");
  int le = find_link(first + 2, SM_ST_EMPTY);
  memset(ring, 0, sizeof ring);
  ring[2] = (uint16_t)(1u << le);
  expect(le >= 0 && sm_ring_error(first + 2, le) == 1, "a ring error on an empty word registered");
  n = build_ring_fragment(evt, bx, first, 3, cnt, 0, ring, f);
  expect((int)(f[2] & 0xFF) == cnt && (f[2] >> 8 & 0xFF) == 0 && (f[n - 2] >> 20 & 0xFF) == 0x21,
         "stub count at the limit in header 2, a dropped word in trailer 0");
  before = sm_failed();
  feed(f, n);
  expect(sm_failed() == before, "an empty word read errored is sent and pushes the last word past the limit");

  /* fragments the new rules refuse */
  enum { NO_RING_FLAG, RING_IN_HEADER, TRUNC_IN_HEADER, RING_UNANNOUNCED, RESERVED };
  static const char *const refused[] = {
      "trailer 0 without the ring-error flag is reported", "the ring-error flag in header 2 is reported",
      "the truncated flag in header 2 with the stub count at the limit is reported",
      "the ring-error flag without a ring error is reported", "a restart count the accept did not take is reported"};
  for (int c = NO_RING_FLAG; c <= RESERVED; c++) {
    int limit = c == TRUNC_IN_HEADER ? 0 : 128;
    next = w_now + 1 + SM_K - 128;
    if (c == TRUNC_IN_HEADER)
      for (int i = 0; i < 3; i++)
        for (int l = 0; l < SM_LINKS; l++) {
          uint32_t st;
          if (truth_status(l, next + i, &st) != SM_ST_EMPTY) limit++;
        }
    first = ring_accept(limit, &evt, &bx);
    memset(ring, 0, sizeof ring);
    int link = find_link(first + 2, SM_ST_EMPTY);
    if (c != RING_UNANNOUNCED && link >= 0) {
      ring[2] = (uint16_t)(1u << link);
      sm_ring_error(first + 2, link);
    }
    n = build_ring_fragment(evt, bx, first, 3, limit, 0, ring, f);
    switch (c) {
      case NO_RING_FLAG:
        f[n - 2] &= ~(0x20u << 20);
        break;
      case RING_IN_HEADER:
        f[2] |= 0x20u << 8;
        break;
      case TRUNC_IN_HEADER:
        f[2] |= 0x01u << 8;
        break;
      case RING_UNANNOUNCED:
        f[n - 2] |= 0x20u << 20;
        break;
      default:
        f[2] |= 0x40u << 8;
        f[n - 2] |= 0x40u << 20;
        break;
    }
    reseal(f, n);
    expect(link >= 0 && feed_quiet(f, n), refused[c]);
  }

  sm_reg_write(SEY_REG_TRUNC_LIMIT, 128, w_now, w_now);
  step(0, 0);
}

/* right after the hand-over the windows hold rows read before it, so the fragments take the loose
   check; later ones are matched exactly */
static void test_ring(void) {
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  long exact = sm_stat(SM_STAT_FRAGMENTS_EXACT);
  ring_cases();
  expect(sm_stat(SM_STAT_FRAGMENTS_EXACT) == exact, "ring cases on the loose check");
  for (int i = 0; i < 200; i++) step(0, 0);
  exact = sm_stat(SM_STAT_FRAGMENTS_EXACT);
  long all = sm_stat(SM_STAT_FRAGMENTS);
  ring_cases();
  expect(sm_stat(SM_STAT_FRAGMENTS_EXACT) - exact == sm_stat(SM_STAT_FRAGMENTS) - all,
         "ring cases on the exact check");
}

/* a write reported for crossing S acts there: TRUNC_LIMIT from the accept of S, a shadow write in
   the crossing of the application waits for the next Resync, LINK_ENABLE masks from row S + 1 */
static void test_write_timing(void) {
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  for (int i = 0; i < 200; i++) step(0, 0);

  int64_t s = w_now + 3;
  sm_reg_write(SEY_REG_TRUNC_LIMIT, 7, s, s);
  while (w_now < s) step(0, 0);
  expect(sm_active(SM_ACT_TRUNC) == 128, "TRUNC_LIMIT unchanged in the crossing before its own");
  step(0, 0);
  expect(sm_active(SM_ACT_TRUNC) == 7, "TRUNC_LIMIT in force in its crossing");

  /* no window open, so a Resync in crossing r applies the shadow values in r + 1 */
  sm_reg_write(SEY_REG_WINDOW_SIZE, 5, w_now, w_now);
  step(0, 0);
  int64_t r = w_now;
  step(0, 4);
  sm_reg_write(SEY_REG_WINDOW_SIZE, 6, r + 1, r + 1);
  step(0, 0);
  int64_t ap = -1;
  sm_last_shadow_apply(&ap);
  expect(ap == r + 1 && sm_active(SM_ACT_WINDOW) == 5, "shadow applied in the crossing after the Resync");
  for (int i = 0; i < 4; i++) step(0, 0);
  expect(sm_active(SM_ACT_WINDOW) == 5, "a shadow write in the crossing of the application stays pending");
  step(0, 4);
  step(0, 0);
  expect(sm_active(SM_ACT_WINDOW) == 6, "the pending shadow write applied by the next Resync");

  s = w_now + 3;
  sm_reg_write(SEY_REG_LINK_ENABLE, 0xFFFF & ~(1u << 7), s, s);
  for (int i = 0; i < 10; i++) step(0, 0);
  int wrong = 0;
  for (int64_t w = s - 2; w <= s + 5; w++) {
    int st, ok;
    uint32_t stub, truth;
    if (!sm_row_get(w, 7, &st, &stub, &ok)) {
      wrong++;
      continue;
    }
    if (w <= s && (ok != SM_OK_EXACT || st != truth_status(7, w, &truth) || stub != truth)) wrong++;
    if (w > s && (ok != SM_OK_MASKED || st != SM_ST_MASKED)) wrong++;
  }
  expect(wrong == 0, "LINK_ENABLE: rows up to S as sent, masked from S + 1");
  expect(sm_active(SM_ACT_ENABLE) == (0xFFFF & ~(1 << 7)), "LINK_ENABLE value in force");

  /* set again with its input clean: back in the row of b + orbit + 2, b the crossing in which its
     first marker from S on enters the delay line */
  s = w_now + 3;
  sm_reg_write(SEY_REG_LINK_ENABLE, 0xFFFF, s, s);
  int64_t b = s + ((off[7] + FIFO - s) % ORBIT + ORBIT) % ORBIT;
  while (w_now < b + ORBIT + 10) step(0, 0);
  wrong = 0;
  for (int64_t w = b + ORBIT - 1; w <= b + ORBIT + 5; w++) {
    int st, ok;
    uint32_t stub, truth;
    if (!sm_row_get(w, 7, &st, &stub, &ok)) {
      wrong++;
      continue;
    }
    if (w < b + ORBIT + 2 && (ok != SM_OK_MASKED || st != SM_ST_MASKED)) wrong++;
    if (w >= b + ORBIT + 2 && (ok != SM_OK_EXACT || st != truth_status(7, w, &truth) || stub != truth)) wrong++;
  }
  expect(wrong == 0, "LINK_ENABLE set: masked up to the row of b + orbit + 1, as sent from b + orbit + 2");
}

/* a realign-all command at guard 2 with nothing moved: masked from the row after its crossing, lock in S + 9,
   then delays longer by the guard from the row after its admission */
static void test_realign(void) {
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  for (int i = 0; i < 200; i++) step(0, 0);
  sm_reg_write(SEY_REG_ALIGN_CONTROL, 2, w_now + 1, w_now + 1);
  int64_t s = w_now + 3;
  sm_reg_write(SEY_REG_COMMAND, SEY_COMMAND_REALIGN, s, s);
  /* isolated word errors away from the marker crossings during the measurement */
  st_override[2][(s + 300) % 8192] = SM_RX_ERRPROP;
  st_override[2][(s + 1500) % 8192] = SM_RX_ERRPROP;
  st_override[5][(s + 2500) % 8192] = SM_RX_IDLE;
  /* each link is confirmed in the crossing one orbit after its first marker from E, and M is the
     crossing after the last of them */
  int64_t e = s + 9, last = -1;
  for (int n = 0; n < SM_LINKS; n++) {
    int64_t b = e + ((off[n] + FIFO - e) % ORBIT + ORBIT) % ORBIT;
    if (b > last) last = b;
  }
  while (w_now < last + ORBIT + 300) step(0, 0);
  int64_t start = -1, end = -1;
  int timeout = sm_align_wait(&start, &end);
  expect(timeout == 0 && start == s && end == s + 9, "realign-all lock wait ends in S + 9");
  int64_t first = -1;
  int wrong = 0;
  for (int64_t w = s; w < w_now - 1; w++) {
    for (int l = 0; l < SM_LINKS; l++) {
      int st, ok;
      uint32_t stub, truth;
      if (!sm_row_get(w, l, &st, &stub, &ok)) {
        wrong++;
        continue;
      }
      if (first < 0 && w > s && st != SM_ST_MASKED) first = w;
      int masked = w > s && (first < 0 || w < first);
      if (masked && (ok != SM_OK_MASKED || st != SM_ST_MASKED)) wrong++;
      guard = first >= 0 && w >= first ? 2 : 0;
      if (!masked && (ok != SM_OK_EXACT || st != truth_status(l, w, &truth) || stub != truth)) wrong++;
    }
  }
  expect(first == last + ORBIT + 22 && wrong == 0,
         "realign-all rows masked until its admission in M + 20, M the crossing after the last confirmation, with "
         "isolated word errors, then later by the guard of 2");
}

/* both order markers wrong in consecutive crossings of link 4: below RX_CONTROL the stubs are errored,
   at it the word phase moves and the link restarts */
static void test_order_slip(void) {
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  sm_reg_write(SEY_REG_RX_CONTROL, 6, w_now + 1, w_now + 1);
  for (int i = 0; i < 20; i++) step(0, 0);
  for (int i = 0; i < 5; i++) {
    int64_t seq = w_now + i;
    push_links(seq);
    stubs[4][seq % 8192] ^= (1u << 31) | (1u << 15);
  }
  for (int i = 0; i < 100; i++) step(0, 0);
  expect(smr_moves(4) == 0 && sm_link_state(4) == SM_LS_ALIGNED, "five crossings below a threshold of six");
  sm_reg_write(SEY_REG_RX_CONTROL, 5, w_now + 1, w_now + 1);
  for (int i = 0; i < 20; i++) step(0, 0);
  for (int i = 0; i < 5; i++) {
    int64_t seq = w_now + i;
    push_links(seq);
    stubs[4][seq % 8192] ^= (1u << 31) | (1u << 15);
  }
  for (int i = 0; i < 100; i++) step(0, 0);
  expect(smr_moves(4) == 2 && sm_link_state(4) == SM_LS_RESTART,
         "five crossings at a threshold of five move the word phase and back, and restart the link");
}

/* one crossing, then the frame of the row before it */
static void frame_step(int except) {
  uint32_t fr[5];
  step(0, 0);
  frame_for_row_except(w_now - 2, fr, except);
  sm_frame(t_of(w_now - 1), fr);
}

/* Link 5, the best of every row, in a slip window: rows shown as sent stay exact, the first row that a
   frame shows without it takes the slip, and the link is masked from the next row. */
static void test_fifo_slip(void) {
  const int link = 5;
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  for (int64_t seq = w_now; seq < w_now + 1000; seq++)
    for (int n = 0; n < SM_LINKS; n++) {
      int k = (int)(((seq - off[n]) % ORBIT + ORBIT) % ORBIT);
      int q = n == link ? 15 : (int)(rnd() % 15);
      stubs[n][seq % 8192] = make_stub(k, n == link ? 1 : (int)(rnd() & 1), q, rnd() & 0x3FFFFF);
    }
  int before = sm_failed();
  for (int i = 0; i < 200; i++) frame_step(-1);
  sm_link_may_slip(link, 1);
  for (int i = 0; i < 50; i++) frame_step(-1);
  expect(sm_failed() == before && sm_link_state(link) == SM_LS_ALIGNED && sm_link_slip_row(link) < 0,
         "rows shown as sent in a slip window are exact");
  int64_t row = w_now - 1;
  frame_step(link);
  expect(sm_failed() == before, "a frame without the link in its slip window passes");
  expect(sm_link_slip_row(link) == row && sm_link_state(link) == SM_LS_SEARCH,
         "the first row without the link takes the slip, and the link searches");
  expect(sm_link_slip_growth(link) > -0.01 && sm_link_slip_growth(link) < 0.01,
         "no growth of the pin-to-delay-line time at the core frequency");
  sm_set_verbose(-1);
  frame_step(-1);
  expect(sm_failed() > before, "the link shown as sent in the row after its slip is reported");
  sm_set_verbose(0);
  before = sm_failed();
  for (int i = 0; i < 50; i++) frame_step(link);
  expect(sm_failed() == before, "the link masked after its slip passes");
  sm_link_may_slip(4, 1);
  sm_link_may_slip(4, 0);
  for (int i = 0; i < 20; i++) frame_step(link);
  expect(sm_failed() == before && sm_link_state(4) == SM_LS_ALIGNED, "a closed slip window keeps the link exact");
}

/* a fresh stub for every crossing, so that a long run does not reuse stubs sent with another offset */
static void step_fresh(int l1a, int code) {
  for (int n = 0; n < SM_LINKS; n++) {
    stubs[n][w_now % 8192] = 0;
    st_override[n][w_now % 8192] = 0;
  }
  step(l1a, code);
}

static void start_guarded(int g, int skew) {
  sm_init();
  guard = g;
  global_offset = 0;
  for (int n = 0; n < SM_LINKS; n++) off[n] = 100 + (int)(rnd() % (unsigned)skew);
  off[0] = 100;
  off[1] = 100 + skew;
  w_now = 0;
  sm_core_reset(0, 0);
  for (int i = 0; i < 10; i++) step_fresh(0, 0);
  sm_core_release(w_now);
  sm_reg_write(SEY_REG_ALIGN_CONTROL, (uint32_t)g, w_now, w_now);
  bcr_w = w_now;
  step_fresh(0, 2);
  /* the realign-all after the core reset keeps the reset guard, so a new one takes g; its arrivals
     are confirmed an orbit after its lock wait */
  sm_reg_write(SEY_REG_COMMAND, SEY_COMMAND_REALIGN, w_now, w_now);
  for (int i = 0; i < ORBIT + 600; i++) step_fresh(0, 0);
}

/* the latest link returns after a loss of signal, late by one crossing or at the same arrival */
static void late_return(int g, int late) {
  start_guarded(g, 40);
  handover();
  int latest = 1;
  for (int i = 0; i < 100; i++) step_fresh(0, 0);
  for (int i = 0; i < 20; i++) {
    st_override[latest][w_now % 8192] = SM_RX_LOS;
    push_links(w_now);
    sm_crossing(w_now, t_of(w_now), 1, sm_fcmd_encode(0, 0));
    w_now++;
    for (int n = 0; n < SM_LINKS; n++) {
      stubs[n][w_now % 8192] = 0;
      st_override[n][w_now % 8192] = 0;
    }
  }
  off[latest] += late;
  for (int i = 0; i < 3 * ORBIT; i++) step_fresh(0, 0);
  int state = sm_link_state(latest);
  long oor = sm_stat(SM_STAT_OUT_OF_RANGE);
  char what[160];
  int want_out = late > g;
  snprintf(what, sizeof what, "guard %d, latest link back %d crossings late: state %d, %ld found out of range", g,
           late, state, oor);
  expect(want_out ? (state == SM_LS_OUT_OF_RANGE && oor == 1) : (state == SM_LS_ALIGNED && oor == 0), what);
}

static void test_guard(void) {
  int in, out;
  sm_guard_range(-1.0, 1, 63, &in, &out);
  expect(!in && out, "a delay of -1 with timing known is out of range");
  sm_guard_range(0.0, 1, 63, &in, &out);
  expect(in && !out, "a delay of 0 with timing known is in range");
  sm_guard_range(66.0, 1, 66, &in, &out);
  expect(in && !out, "a delay of 63 + 3 at guard 3 is in range");
  sm_guard_range(67.0, 1, 66, &in, &out);
  expect(!in && out, "a delay of 64 + 3 at guard 3 is out of range");
  sm_guard_range(-0.5, 1, 63, &in, &out);
  expect(!in && !out, "a delay half a crossing off leaves the outcome open");
  sm_guard_range(0.0, 0, 63, &in, &out);
  expect(!in && !out, "a delay of 0 with the timing unknown leaves the outcome open");

  /* reference and latency at every guard, skew 63 at guard 3 */
  for (int g = 0; g <= 3; g++) {
    int skew = g == 3 ? 63 : 40;
    start_guarded(g, skew);
    handover();
    expect(sm_active(SM_ACT_REF_GUARD) == g, "guard of the reference taken from ALIGN_CONTROL");
    sm_latency_reset();
    int before = sm_failed();
    for (int i = 0; i < 200; i++) {
      step_fresh(0, 0);
      uint32_t fr[5];
      frame_for_row(w_now - 2, fr);
      sm_frame(t_of(w_now - 1), fr);
    }
    char what[160];
    snprintf(what, sizeof what, "guard %d, skew %d: frames exact", g, skew);
    expect(sm_failed() == before, what);
    int bad = 0, measured = 0;
    for (int n = 0; n < SM_LINKS; n++) {
      double mn, mx;
      long c;
      sm_latency(n, &mn, &mx, &c);
      if (!c) continue;
      measured++;
      double want = FIFO + 1 + g + (4000.0 + 300.0 * n) / CROSSING_PS;
      if (mn < want - 1e-9 || mx > want + 1e-9) {
        bad++;
        printf("link %d latency %.4f to %.4f, expected %.4f\n", n, mn, mx, want);
      }
    }
    snprintf(what, sizeof what, "guard %d: latency of every link, less its skew, grows by the guard (%d links)", g,
             measured);
    expect(bad == 0 && measured >= 8, what);
  }

  /* a reference that ignores the guard is refused */
  start_guarded(2, 40);
  guard = 0;
  int before = sm_failed();
  uint32_t ls[SM_LINKS];
  int R = 0;
  for (int j = 0; j < SM_LINKS; j++)
    if ((off[j] + FIFO) % ORBIT > R) R = (off[j] + FIFO) % ORBIT;
  for (int n = 0; n < SM_LINKS; n++) {
    int p = (off[n] + FIFO) % ORBIT;
    ls[n] = (uint32_t)(R - p) | (1u << 8) | ((uint32_t)p << 12);
  }
  int ref_bx = (int)(((R - bcr_w) % ORBIT + ORBIT) % ORBIT);
  int f = sm_align(w_now, (uint32_t)R | ((uint32_t)ref_bx << 16), ls, 0, 0, 0);
  expect(f > 0 && sm_failed() > before, "a reference without the guard of ALIGN_CONTROL fails the hand-over");

  /* a guard written after the core reset leaves the reference of the realign-all after it at 0 */
  sm_init();
  guard = 0;
  global_offset = 0;
  for (int n = 0; n < SM_LINKS; n++) off[n] = 100 + (int)(rnd() % 40u);
  w_now = 0;
  sm_core_reset(0, 0);
  for (int i = 0; i < 10; i++) step_fresh(0, 0);
  sm_core_release(w_now);
  sm_reg_write(SEY_REG_ALIGN_CONTROL, 2, w_now, w_now);
  bcr_w = w_now;
  step_fresh(0, 2);
  for (int i = 0; i < 600; i++) step_fresh(0, 0);
  handover();
  expect(sm_active(SM_ACT_REF_GUARD) == 0, "reference after a core reset taken with the reset guard");

  late_return(0, 0);
  late_return(0, 1);
  late_return(2, 1);
  late_return(2, 2);
  late_return(2, 3);
}

/* one crossing with fresh stubs and fast-command code, link n sent with status st and, when corrupt is
   set, with its marker bit inverted */
/* one crossing with only link n sending, its word at status st and, where flip is not 0, a word with
   the bits of flip inverted */
static void step_link_word(int n, int st, uint32_t flip, int code) {
  for (int j = 0; j < SM_LINKS; j++) {
    stubs[j][w_now % 8192] = 0;
    st_override[j][w_now % 8192] = 0;
  }
  st_override[n][w_now % 8192] = st;
  if (flip) {
    int k = (int)(((w_now - off[n]) % ORBIT + ORBIT) % ORBIT);
    stubs[n][w_now % 8192] = make_stub(k, 1, 5, rnd() & 0x3FFFFF) ^ flip;
  }
  step(0, code);
}

static void step_link(int n, int st, int corrupt, int code) { step_link_word(n, st, corrupt ? 1u << 30 : 0, code); }

/* link n out of sync after a loss of signal; returns the first crossing of clean data */
static int64_t lose_signal(int n) {
  for (int i = 0; i < 100; i++) step_link(n, 0, 0, 0);
  for (int i = 0; i < 20; i++) step_link(n, SM_RX_LOS, 0, 0);
  return w_now;
}

/* rows of link n from lo to hi, each masked or as sent; returns the rows that are neither */
static int rows_are(int n, int64_t lo, int64_t hi, int exact) {
  int wrong = 0;
  for (int64_t w = lo; w <= hi; w++) {
    int st, ok;
    uint32_t stub, truth;
    if (!sm_row_get(w, n, &st, &stub, &ok))
      wrong++;
    else if (exact ? ok != SM_OK_EXACT || st != truth_status(n, w, &truth) || stub != truth
                   : ok != SM_OK_MASKED)
      wrong++;
  }
  return wrong;
}

/* The marker that would confirm the earliest link is lost in a word error, so the measurement ends at
   its limit E + 2 * orbit + 2 without that link, which stays masked and searches. The reference is that
   of the latest link and does not move. */
static void test_realign_limit(void) {
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  for (int i = 0; i < 200; i++) step(0, 0);
  int64_t s = w_now + 3;
  sm_reg_write(SEY_REG_COMMAND, SEY_COMMAND_REALIGN, s, s);
  int64_t e = s + 9, first = INT64_MAX;
  int lost = 0;
  for (int n = 0; n < SM_LINKS; n++) {
    int64_t b = e + ((off[n] + FIFO - e) % ORBIT + ORBIT) % ORBIT;
    if (b < first) {
      first = b;
      lost = n;
    }
  }
  st_override[lost][(first + ORBIT - FIFO) % 8192] = SM_RX_ERRPROP;
  while (w_now < e + 2 * ORBIT + 300) step(0, 0);
  int64_t admit = e + 2 * ORBIT + 2 + 21;
  int wrong = 0;
  for (int n = 0; n < SM_LINKS; n++) {
    if (n == lost) continue;
    wrong += rows_are(n, s + 1, admit - 1, 0);
    wrong += rows_are(n, admit, w_now - 1, 1);
  }
  wrong += rows_are(lost, s + 1, w_now - 1, 0);
  expect(wrong == 0 && sm_realign_done() == admit - 1 && sm_link_state(lost) == SM_LS_SEARCH,
         "realign-all ended at E + 2 * orbit + 2 with a link whose confirming marker was lost left searching");
}

/* Link n out of sync after a loss of signal, with the first marker of its clean data at least eight
   crossings into it; returns the crossing in which that marker is sent. */
static int64_t lose_signal_before_marker(int n) {
  for (int i = 0; i < 100; i++) step_link(n, 0, 0, 0);
  for (int i = 0; i < 20; i++) step_link(n, SM_RX_LOS, 0, 0);
  while (((off[n] - w_now) % ORBIT + ORBIT) % ORBIT < 8) step_link(n, SM_RX_LOS, 0, 0);
  return w_now + ((off[n] - w_now) % ORBIT + ORBIT) % ORBIT;
}

/* One corrupted marker sent flip crossings after the first marker of the search of link 3, and where
   second is not 0 the word sent second crossings after that marker at status st with the bits of
   second_flip inverted. The rows must be masked up to masked_to and as sent from exact_from, both
   counted from the first marker. */
static void marker_case(int flip, int second, int st, uint32_t second_flip, int64_t masked_to, int64_t exact_from,
                        const char *what) {
  const int link = 3;
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  int64_t marker = lose_signal_before_marker(link);
  int64_t clean = w_now;
  int wrong = 0;
  while (w_now < marker + exact_from + 200) {
    if (w_now == marker + flip)
      step_link_word(link, 0, 1u << 30, 0);
    else if (second && w_now == marker + second)
      step_link_word(link, st, second_flip, 0);
    else
      step_link(link, 0, 0, 0);
    /* the row ring holds less than the longest case, so masked rows are checked as they are made */
    if (w_now == marker + masked_to + 2) wrong += rows_are(link, clean + 128, marker + masked_to, 0);
  }
  wrong += rows_are(link, marker + exact_from, w_now - 1, 1);
  expect(wrong == 0 && sm_link_state(link) == SM_LS_ALIGNED, what);
}

static void test_marker_rule(void) {
  /* the marker an orbit later confirms the arrival, and the corrupted word only moves the latest
     readmission to two orbits after it */
  marker_case(4, 0, 0, 0, ORBIT - 1, 2 * ORBIT + 12,
              "a corrupted marker after the first marker of the search leaves its confirmation an orbit later");
  /* the corrupted marker gives the arrival, and its crossing an orbit later, readable without the
     marker, moves the arrival to the one real marker since */
  marker_case(-4, 0, 0, 0, ORBIT - 1, 3 * ORBIT + 8,
              "a corrupted marker before the first marker of the search, in step with its LSBs, gives way to it");
  /* a marker with LSBs 11 is not readable, so the real marker gives the arrival */
  marker_case(-5, 0, 0, 0, ORBIT - 1, 2 * ORBIT + 12,
              "a corrupted marker with LSBs other than 00 before the first marker of the search gives no arrival");
  /* The word in the marker crossing of the corrupted marker an orbit later fails the status tests, so
     the real marker before it and the one after it are both counted and the next marker crossing keeps
     the arrival. The one after that moves it to the real marker, which confirms it at 3 * orbit. */
  marker_case(-4, ORBIT - 4, SM_RX_ERRPROP, 0, 3 * ORBIT - 1, 5 * ORBIT + 8,
              "an unreadable word in the marker crossing leaves the count of other markers going on");
  /* the word in that marker crossing lacks the marker and has LSBs 01, which still moves the arrival */
  marker_case(-4, ORBIT - 4, 0, 1u << 28, ORBIT - 1, 3 * ORBIT + 8,
              "a word without the marker in the marker crossing moves the arrival whatever its LSBs");
}

/* rows lo to hi of link n as sent through a total delay, a marker away from aligned crossing 0 or a
   word without it there errored */
static int rows_through(int n, int64_t lo, int64_t hi, int delay) {
  int wrong = 0;
  for (int64_t w = lo; w <= hi; w++) {
    int st, ok;
    uint32_t stub;
    uint32_t sent = stubs[n][(w - delay - FIFO) % 8192];
    int marker = (int)((sent >> 30) & 1);
    int want = marker != (sm_aligned_crossing(w) == 0) ? SM_ST_ERRORED : ((sent >> 27) & 1) ? SM_ST_VALID : SM_ST_EMPTY;
    if (!sm_row_get(w, n, &st, &stub, &ok) || ok != SM_OK_EXACT || st != want || stub != sent) wrong++;
  }
  return wrong;
}

static int total_delay(int n) {
  int R = 0;
  for (int j = 0; j < SM_LINKS; j++)
    if ((off[j] + FIFO) % ORBIT > R) R = (off[j] + FIFO) % ORBIT;
  return R - (off[n] + FIFO) % ORBIT;
}

/* one crossing with fresh stubs, since the longest case outlasts the stubs kept */
static void step_new(void) {
  for (int j = 0; j < SM_LINKS; j++) stubs[j][w_now % 8192] = 0;
  step(0, 0);
}

/* Right after the stub of its crossing `after`, the transmitter of link n moves by `slip` crossings,
   4 to skip four and -4 to step back four, keeping its crossing LSBs. The marker of the new timing an
   orbit after its first one confirms the new arrival in crossing c: the row of c is delivered errored
   through the old delay, the row of c + 1 is masked, and the link is back through the new delay from
   the row of c + 2, or found out of range and masked.
   With restart set the link comes back from a receiver restart first, so the model does not know in
   which crossing its words enter the delay line, and the rows around c stay open. */
static void slip_case(int n, int after, int slip, int restart, const char *what) {
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  for (int i = 0; i < 200; i++) step(0, 0);
  /* -1 takes the earliest link, -2 the latest */
  if (n < 0) {
    int latest = n == -2;
    n = 0;
    for (int j = 1; j < SM_LINKS; j++)
      if (latest ? off[j] > off[n] : off[j] < off[n]) n = j;
  }
  if (restart) {
    int64_t clean = w_now + 8;
    sm_link_restart(n, t_of(clean));
    while (w_now < clean + 2 * ORBIT + 200) step_new();
    expect(sm_link_state(n) == SM_LS_ALIGNED, "a link back from a receiver restart before its slip");
  }
  int open = restart ? 2 : 0;
  int delay = total_delay(n), moved = delay + slip;
  int in_range = moved >= 0 && moved <= 63;
  int64_t s = w_now + ((off[n] + after - w_now) % ORBIT + ORBIT) % ORBIT;
  while (w_now <= s) step_new();
  long oos0 = sm_stat(SM_STAT_OUT_OF_SYNC), readmit0 = sm_stat(SM_STAT_READMIT), found0 = sm_stat(SM_STAT_OUT_OF_RANGE);
  off[n] -= slip;
  int64_t first = s + 1 + ((off[n] - (s + 1)) % ORBIT + ORBIT) % ORBIT;
  int64_t c = first + ORBIT + FIFO;
  while (w_now < c + 300) step_new();

  int wrong = rows_through(n, s + FIFO + delay - 8, c - 1 - open, delay);
  int st, ok;
  uint32_t stub;
  uint32_t sent = stubs[n][(c - delay - FIFO) % 8192];
  if (!restart && (!sm_row_get(c, n, &st, &stub, &ok) || ok != SM_OK_EXACT || st != SM_ST_ERRORED || stub != sent))
    wrong++;
  if (!restart && in_range)
    wrong += rows_are(n, c + 1, c + 1, 0) + rows_through(n, c + 2, w_now - 1, moved);
  else if (!restart)
    wrong += rows_are(n, c + 1, w_now - 1, 0);
  else
    wrong += rows_through(n, c + 2 * open, w_now - 1, moved);
  expect(wrong == 0 && sm_stat(SM_STAT_OUT_OF_SYNC) == oos0 + 1 &&
             sm_stat(SM_STAT_READMIT) == readmit0 + (in_range ? 1 : 0) &&
             sm_stat(SM_STAT_OUT_OF_RANGE) == found0 + (in_range ? 0 : 1) &&
             sm_link_state(n) == (in_range ? SM_LS_ALIGNED : SM_LS_OUT_OF_RANGE),
         what);
}

static void test_slip_readmit(void) {
  slip_case(-1, 0, 4, 0, "a skip of four crossings is out of sync at the confirmation and back in the crossing after");
  slip_case(-1, 3, -4, 0, "a step back of four crossings is out of sync at the confirmation and back in the crossing after");
  slip_case(-2, 3, -4, 0, "the latest link stepping back four crossings is out of sync and then out of range");
  slip_case(-1, 0, 4, 1, "a skip of four crossings with the delay-line entry not known is back within two rows");
}

/* a Resync restarts out-of-range links two crossings later and leaves a searching link's run alone */
static void test_resync_search(void) {
  late_return(0, 1);
  long found = sm_stat(SM_STAT_OUT_OF_RANGE);
  int64_t r = w_now;
  step_fresh(0, 4);
  while (w_now < r + ORBIT - 2) step_fresh(0, 0);
  long early = sm_stat(SM_STAT_OUT_OF_RANGE);
  while (w_now < r + 2 * ORBIT + 20) step_fresh(0, 0);
  expect(early == found && sm_stat(SM_STAT_OUT_OF_RANGE) == found + 1 && sm_link_state(1) == SM_LS_OUT_OF_RANGE,
         "an out-of-range link searches again from the Resync and is found again an orbit later");

  const int link = 5;
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  int64_t clean = lose_signal(link);
  while (w_now < clean + ORBIT / 2) step_link(link, 0, 0, 0);
  step_link(link, 0, 0, 4);
  while (w_now < clean + 2 * ORBIT + 300) step_link(link, 0, 0, 0);
  /* the search counts from the out-of-sync row, which the lost words reach after the link's delay */
  expect(rows_are(link, clean + 2 * ORBIT + 100, w_now - 1, 1) == 0 && sm_link_state(link) == SM_LS_ALIGNED,
         "a searching link is readmitted within two orbits of its search with a Resync in its run");
}

/* a receiver restart whose clean time never comes, then one with the real clean time */
static void test_restart_clean_time(void) {
  const int link = 9;
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  for (int i = 0; i < 100; i++) step_link(link, 0, 0, 0);
  sm_link_restart(link, 0x7FFFFFFFFFFFll);
  for (int i = 0; i < 100; i++) step_link(link, 0, 0, 0);
  int64_t clean = w_now + 8;
  sm_link_restart(link, t_of(clean));
  while (w_now < clean + 2 * ORBIT + 200) step_link(link, 0, 0, 0);
  expect(rows_are(link, clean + 2 * ORBIT + 8, w_now - 1, 1) == 0 && sm_link_state(link) == SM_LS_ALIGNED,
         "a receiver restart takes the clean time of the last restart");
}

/* PRBS-31 of O.150 bit by bit: b(k) = b(k - 31) ^ b(k - 28) */
#define PRBS_BITS (32 * 4000 + 64)
static uint8_t prbs_sent[PRBS_BITS], prbs_rcvd[PRBS_BITS];

static void prbs_generate(uint32_t seed) {
  for (int k = 0; k < 31; k++) prbs_sent[k] = (uint8_t)((seed >> k) & 1);
  for (int k = 31; k < PRBS_BITS; k++) prbs_sent[k] = prbs_sent[k - 31] ^ prbs_sent[k - 28];
}

static uint32_t prbs_pair(const uint8_t *bits, int first) {
  uint32_t v = 0;
  for (int i = 0; i < 32; i++) v = (v << 1) | bits[first + i];
  return v;
}

/* the predictor against a bit-serial checker, at every pairing phase, with and without bit errors */
static void test_prbs_predictor(void) {
  int wrong = 0, errored = 0, clean = 0;
  for (int phase = 0; phase < 32; phase++) {
    prbs_generate(rnd() | 1u);
    memcpy(prbs_rcvd, prbs_sent, sizeof prbs_rcvd);
    int pairs = (PRBS_BITS - 64) / 32;
    for (int k = 0; k < PRBS_BITS; k++)
      if (phase % 2 && rnd() % 700 == 0) prbs_rcvd[k] ^= 1;
    for (int j = 1; j < pairs; j++) {
      int first = phase + 32 * j;
      int serial = 0;
      for (int k = first; k < first + 32; k++) serial |= prbs_rcvd[k] != (prbs_rcvd[k - 31] ^ prbs_rcvd[k - 28]);
      uint32_t previous = prbs_pair(prbs_rcvd, first - 32), pair = prbs_pair(prbs_rcvd, first);
      int model = sm_prbs_predict(previous, pair) != pair;
      if (model != serial) wrong++;
      if (serial) errored++;
      else clean++;
    }
  }
  printf("PRBS predictor: %d pairs clean, %d errored\n", clean, errored);
  expect(wrong == 0 && errored > 1000 && clean > 1000, "PRBS predictor equals the bit-serial checker");
  /* a single bit error is mispredicted at its own place, 28 and 31 bits on */
  prbs_generate(0x1234567u);
  memcpy(prbs_rcvd, prbs_sent, sizeof prbs_rcvd);
  prbs_rcvd[32 * 10 + 2] ^= 1;
  int hits = 0;
  for (int j = 1; j < 20; j++) {
    uint32_t pair = prbs_pair(prbs_rcvd, 32 * j);
    hits += sm_prbs_predict(prbs_pair(prbs_rcvd, 32 * (j - 1)), pair) != pair;
  }
  expect(hits == 2, "a bit error near the end of a pair errs that pair and the next");
}

/* lock, counted errors, lock loss, a missing pair, counters and monitor events */
static void test_prbs_checker(void) {
  const int a = 3, b = 11;
  const int64_t w0 = 100;
  prbs_generate(0x2468ACEu);
  sm_init();
  sm_set_verbose(-1);
  sm_prbs_core_reset();
  sm_prbs_reg_write(SEY_REG_PRBS_ENABLE, (1u << a) | (1u << b), w0, w0);
  /* pair index j reaches the checkers in crossing w0 + j; per crossing, what each link sends:
     0 clean, 1 one bit flipped, 2 not delivered */
  static const char plan_a[] = "00000000000000000000" "1001" "000000" "11111" "0000000000000000000" "2000000000";
  static const char plan_b[] = "00000000000000000000" "1000" "000000" "00000" "0000000000000000000" "0000000000";
  int len = (int)strlen(plan_a);
  int locked_a = -1;
  for (int j = 0; j < len; j++) {
    int64_t w = w0 + j, t = w * CROSSING_PS;
    for (int l = 0; l < 2; l++) {
      int link = l ? b : a;
      char c = (l ? plan_b : plan_a)[j];
      uint32_t pair = prbs_pair(prbs_sent, 32 * j);
      if (c == '1') pair ^= 1u << (rnd() % 32);
      /* the model takes two crossings from the pin to the FIFO read */
      if (c != '2') sm_prbs_push(link, pair, SM_RX_NORMAL, SM_RX_NORMAL, t - 2 * CROSSING_PS);
    }
    sm_prbs_crossing(w, t, 0);
    if (locked_a < 0 && (sm_prbs_value(SM_PRBS_STATUS, 0, w) >> a) & 1) locked_a = j;
  }
  int64_t end = w0 + len - 1;
  /* the first pair has no history, so lock comes with pair 16 after it */
  expect(locked_a == 16, "PRBS lock after 16 clean pairs following the first");
  /* link a: pairs 20 and 23 (two with one pair between, flips errors as the next pairs may carry
     them), a run of five that loses the lock after four counted, then after relocking a missing
     pair and the pair after it */
  int64_t err_a = sm_prbs_value(SM_PRBS_COUNTER, 200 + a, end);
  int64_t loss_a = sm_prbs_value(SM_PRBS_COUNTER, 216 + a, end);
  int64_t err_b = sm_prbs_value(SM_PRBS_COUNTER, 200 + b, end);
  printf("PRBS checker: link %d %lld errored pairs, %lld lock losses; link %d %lld errored pairs\n", a,
         (long long)err_a, (long long)loss_a, b, (long long)err_b);
  expect(sm_prbs_stat(a, SM_PRBS_STAT_LOSSES) == 1 && loss_a == 1, "one lock loss counted");
  expect(err_a == sm_prbs_stat(a, SM_PRBS_STAT_COUNTED) && err_a >= 2 + 4 + 1 && err_a <= 4 + 4 + 2,
         "errored pairs counted while locked only");
  expect(err_b >= 1 && err_b <= 2, "one flipped bit counts one or two pairs");
  expect(((sm_prbs_value(SM_PRBS_STATUS, 0, end) >> a) & 1) == 1, "a missing pair and its successor keep the lock");
  expect(sm_prbs_value(SM_PRBS_ALARM, 0, end) == 1, "PRBS alarm set");
  expect(sm_prbs_value(SM_PRBS_COUNTER, 160 + 33, end) == 1, "one crossing with a lock loss");
  /* both links err in the crossing of pair 20, so the monitor counts fewer crossings than pairs */
  expect(sm_prbs_value(SM_PRBS_COUNTER, 160 + 32, end) < err_a + err_b, "monitor counts crossings, not pairs");
  for (int j = len; j < len + 2; j++)
    for (int l = 0; l < 2; l++)
      sm_prbs_push(l ? b : a, prbs_pair(prbs_sent, 32 * j), SM_RX_NORMAL, SM_RX_NORMAL, (w0 + j - 2) * CROSSING_PS);
  sm_prbs_reg_write(SEY_REG_COUNTER_CLEAR, 200 + a, end + 1, end + 1);
  sm_prbs_reg_write(SEY_REG_ALARM, 1u << 16, end + 1, end + 1);
  sm_prbs_crossing(end + 1, (end + 1) * CROSSING_PS, 0);
  expect(sm_prbs_value(SM_PRBS_COUNTER, 200 + a, end + 1) == 0 && sm_prbs_value(SM_PRBS_COUNTER, 216 + a, end + 1) == 1,
         "COUNTER_CLEAR clears one counter");
  expect(sm_prbs_value(SM_PRBS_ALARM, 0, end + 1) == 0, "ALARM bit 16 cleared by a written one");
  sm_prbs_reg_write(SEY_REG_PRBS_ENABLE, 0, end + 2, end + 2);
  sm_prbs_crossing(end + 2, (end + 2) * CROSSING_PS, 0);
  expect(sm_prbs_value(SM_PRBS_STATUS, 0, end + 2) == 0 && sm_prbs_value(SM_PRBS_COUNTER, 216 + b, end + 2) == 0,
         "leaving PRBS mode unlocks without a lock loss");
}

/* spy: status over a capture, the words against the rows as sent, an early trigger, a read while
   capturing, auto-increment and a double error */
static uint64_t spy_truth(int link, int64_t w) {
  uint32_t stub;
  int st = truth_status(link, w, &stub);
  return ((uint64_t)st << 32) | stub;
}

static void spy_write(int addr, uint32_t value) {
  sm_reg_write(addr, value, w_now, w_now);
  step(0, 0);
}

static void test_spy(void) {
  const int link = 4, pre = 2;
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  spy_write(SEY_REG_SPY_ADDR, 9);
  expect(sm_spy_addr_reg() == (SEY_SPY_NOT_READY | 9) && sm_spy_data_reg() == 0, "a read before any capture is not ready");

  /* register command, pre-trigger 2 */
  spy_write(SEY_REG_SPY_CONTROL, (uint32_t)(link | SEY_SPY_SOURCE_COMMAND << 4 | pre << 8));
  int64_t arm = w_now;
  spy_write(SEY_REG_COMMAND, SEY_COMMAND_SPY_ARM);
  for (int i = 0; i < 5; i++) step(0, 0);
  int64_t x = w_now;
  spy_write(SEY_REG_COMMAND, SEY_COMMAND_SPY_TRIGGER);
  int64_t t = x + 2, last = t + 63 - pre;
  for (int i = 0; i < 10; i++) step(0, 0);
  spy_write(SEY_REG_SPY_ADDR, SEY_SPY_AUTO_INCREMENT | 1);
  expect(sm_spy_addr_reg() == (SEY_SPY_AUTO_INCREMENT | SEY_SPY_NOT_READY | 1), "a read during the capture is not ready");
  while (w_now <= last + 12) step(0, 0);
  uint32_t bx = (uint32_t)((t - bcr_w) % ORBIT) << SEY_SPY_TRIGGER_BX_SHIFT;
  expect(sm_spy_status(arm) == 0 && sm_spy_status(arm + 1) == SEY_SPY_ARMED, "armed from the crossing after the arm");
  expect(sm_spy_status(t - 1) == SEY_SPY_ARMED && sm_spy_status(t) == (SEY_SPY_TRIGGERED | bx) &&
             sm_spy_status(last) == (SEY_SPY_TRIGGERED | bx) && sm_spy_status(last + 1) == (SEY_SPY_DONE | bx),
         "triggered from the trigger row to the last row, then done");
  int wrong = 0;
  for (int i = 0; i < 64; i++)
    if (sm_spy_word(i) != (int64_t)spy_truth(link, t - pre + i)) wrong++;
  expect(wrong == 0, "the 64 words are the rows from t - P on");
  spy_write(SEY_REG_SPY_ADDR, SEY_SPY_AUTO_INCREMENT | 63);
  uint64_t w63 = spy_truth(link, t - pre + 63), w0 = spy_truth(link, t - pre);
  expect(sm_spy_addr_reg() == (SEY_SPY_AUTO_INCREMENT | (uint32_t)(w63 >> 32) << 16 | 63) && sm_spy_data_reg() == (uint32_t)w63,
         "word 63 read after done");
  sm_spy_data_read(w_now);
  expect(sm_spy_addr_reg() == (SEY_SPY_AUTO_INCREMENT | (uint32_t)(w0 >> 32) << 16 | 0) && sm_spy_data_reg() == (uint32_t)w0,
         "auto-increment wraps from 63 to 0");
  sm_spy_upset(7, 0x300000001ull, 2);
  spy_write(SEY_REG_SPY_ADDR, 7);
  uint64_t w7 = spy_truth(link, t - pre + 7) ^ 0x300000001ull;
  expect(sm_spy_addr_reg() == (SEY_SPY_READ_ERROR | (uint32_t)((w7 >> 32) & 3) << 16 | 7) && sm_spy_data_reg() == (uint32_t)w7 &&
             sm_spy_stat(SM_SPY_STAT_UNCORRECTABLE) == 1,
         "a double error is returned as stored and flagged");

  /* accepts, pre-trigger 40: the accept three rows into the capture is ignored */
  spy_write(SEY_REG_SPY_CONTROL, (uint32_t)(link | SEY_SPY_SOURCE_ACCEPT << 4 | 40 << 8));
  arm = w_now;
  sm_reg_write(SEY_REG_COMMAND, SEY_COMMAND_SPY_ARM, arm, arm);
  step(0, 0);
  step(1, 0);
  for (int i = 0; i < 60; i++) step(0, 0);
  int64_t accept = w_now;
  step(1, 0);
  while (w_now <= accept + 2 + 63 - 40 + 2) step(0, 0);
  expect(sm_spy_stat(SM_SPY_STAT_EARLY) == 1 && sm_spy_stat(SM_SPY_STAT_TRIGGERS) == 2, "an early accept ignored, a later one taken");
  expect(sm_spy_word(40) == (int64_t)spy_truth(link, accept + 2), "the accept row at address P");
}

/* SECDED code, and the expectations the SEU campaign takes from the model */
static void test_seu(void) {
  expect(sm_ecc_check(1, 34) == 0x07 && sm_ecc_check(2, 34) == 0x0B && sm_ecc_check(1ull << 33, 34) == 0x68,
         "Hsiao columns are the three-bit values of 7 bits in ascending order");
  int bad = 0;
  for (int i = 0; i < 200; i++) {
    uint64_t data = ((uint64_t)rnd() << 2 | (rnd() & 3)) & ((1ull << 34) - 1);
    uint64_t word = data | ((uint64_t)sm_ecc_check(data, 34) << 34);
    int a = (int)(rnd() % 41), b = (int)((a + 1 + rnd() % 40) % 41);
    uint32_t one = sm_ecc_syndrome(word ^ (1ull << a), 34), two = sm_ecc_syndrome(word ^ (1ull << a) ^ (1ull << b), 34);
    if (sm_ecc_syndrome(word, 34) != 0 || __builtin_popcount(one) % 2 != 1 || two == 0 || __builtin_popcount(two) % 2)
      bad++;
  }
  expect(bad == 0, "clean words decode, single errors have odd syndromes, double errors even nonzero ones");

  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  for (int i = 0; i < 200; i++) step(0, 0);
  sm_seu_clear();

  /* a delay-line double error makes the word errored in the row that reads it */
  int64_t w = w_now + 1;
  int link = -1;
  uint32_t stub = 0;
  for (int l = 0; l < SM_LINKS && link < 0; l++)
    if (truth_status(l, w, &stub) == SM_ST_VALID && stub) link = l;
  expect(link >= 0 && sm_seu_delay_word(link, stub, 2, w_now, w_now + 10), "delay-line upset registered");
  for (int i = 0; i < 4; i++) step(0, 0);
  int st = -1, ok = 0;
  uint32_t got = 0;
  expect(sm_row_get(w, link, &st, &got, &ok) && st == SM_ST_ERRORED && got == stub,
         "the row reading a delay-line double error has the word errored, stub as stored");
  expect(sm_seu_delay_open(w_now) == 0 && sm_seu_expected(2 * SM_MEM_DELAY + 1) == 1, "one delay-line uncorrectable");

  /* a latency-buffer double error of a row not yet read, and one already read */
  expect(sm_seu_latency_word(w_now - 3, 0, 2, w_now) == 1 && sm_row_get(w_now - 3, 0, &st, &got, &ok) &&
             st == SM_ST_ERRORED,
         "a latency-buffer double error makes the row word errored");
  expect(sm_seu_latency_word(w_now - 200, 0, 2, w_now) == 0, "a row already read takes no upset");
  expect(sm_seu_expected(2 * SM_MEM_LATENCY + 1) == 1, "one latency-buffer uncorrectable");

  /* both descriptor copies lost: the five-word form with the descriptor-error flag */
  uint32_t evt, f[8];
  int bx;
  int64_t first = ring_accept(128, &evt, &bx);
  int64_t T = first - SM_K + 128;
  expect(sm_seu_descriptor(T, 2, 2) == 1, "the accept of the lost descriptor is outstanding");
  f[0] = 0xA0000000u | (3u << 24) | evt;
  f[1] = 0xFFF;
  f[2] = 0x04u << 8;
  f[3] = 0xE0000000u | (0x04u << 20) | 5u;
  f[4] = crc_bitwise(f, 4);
  int before = sm_failed();
  feed(f, 5);
  expect(sm_failed() == before, "a descriptor lost in both copies gives the five-word form");
  expect(sm_seu_expected(2 * SM_MEM_DESCRIPTOR + 1) == 1 && sm_seu_expected(SM_SEU_EXP_DESCRIPTOR) == 1,
         "one descriptor uncorrectable for the read of both failing copies, and one descriptor error");
  first = ring_accept(128, &evt, &bx);
  T = first - SM_K + 128;
  sm_seu_descriptor(T, 2, 2);
  f[0] = 0xA0000000u | (3u << 24) | evt;
  f[1] = 0xFFF;
  f[2] = 0x02u << 8;
  f[3] = 0xE0000000u | (0x02u << 20) | 5u;
  f[4] = crc_bitwise(f, 4);
  expect(feed_quiet(f, 5), "a lost-event form in place of a descriptor error is reported");
}

/* credits and runs, with the output stalled and fragments fed later in accept order */

typedef struct {
  int64_t T;
  int bx;
  uint32_t evt;
  int lost;
  int rc;
} sent_t;

static sent_t sent[128];
static int nsent, nfed;

static void send_accept(int code, int lost, uint32_t evt) {
  sent_t *s = &sent[nsent++];
  s->T = w_now;
  s->bx = (int)((w_now - bcr_w) % ORBIT);
  s->evt = evt;
  s->lost = lost;
  step(1, code);
  s->rc = restarts;
}

static int build_lost(uint32_t evt, int rc, uint32_t *f) {
  uint32_t flags = 0x02u | ((uint32_t)rc << 6);
  f[0] = 0xA0000000u | (3u << 24) | evt;
  f[1] = 0xFFF;
  f[2] = flags << 8;
  f[3] = 0xE0000000u | (flags << 20) | 5u;
  f[4] = crc_bitwise(f, 4);
  return 5;
}

/* fragments up to the given count, one of them of the other kind or, with a delta, another event counter */
static void feed_sent(int upto, int flip, int evt_delta) {
  uint32_t f[300];
  for (; nfed < upto; nfed++) {
    const sent_t *s = &sent[nfed];
    int lost = s->lost ^ (nfed == flip && !evt_delta);
    uint32_t evt = s->evt + (uint32_t)(nfed == flip ? evt_delta : 0);
    build_rc = s->rc;
    int n = lost ? build_lost(evt, s->rc, f) : build_fragment(evt, s->bx, s->T + SM_K - 128, 3, 128, 0, f);
    build_rc = -1;
    feed(f, n);
  }
}

static void quiet(int crossings) {
  for (int i = 0; i < crossings; i++) step(0, 0);
}

static void runs_start(void) {
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  quiet(200);
  nsent = nfed = 0;
}

/* Four resets while every credit is taken: each of the first four ends its run and takes a run entry,
   the fifth finds none free, so the run goes on and its events continue its count. A credit freed
   while no two run entries are free leaves the run open, and the first accept after the run carries
   the restarted count. */
static int runs_through_reset(int flip, int evt_delta) {
  runs_start();
  int before = sm_failed();
  uint32_t counter = 0;
  for (int i = 0; i < 60; i++) send_accept(0, 0, counter++);
  quiet(2);
  send_accept(0, 1, counter++);
  for (int r = 0; r < 4; r++) {
    quiet(2);
    step(0, 3);
    counter = 0;
    quiet(2);
    send_accept(0, 1, counter++);
  }
  quiet(2);
  step(0, 3);
  counter = 0;
  uint32_t run = sent[nsent - 1].evt;
  /* the run goes on with the count of its first accept */
  int run_rc = sent[nsent - 1].rc;
  quiet(2);
  send_accept(0, 1, ++run);
  sent[nsent - 1].rc = run_rc;
  counter++;
  send_accept(0, 1, ++run);
  sent[nsent - 1].rc = run_rc;
  counter++;

  /* ten credits back, no run entry */
  quiet(SM_K + 3);
  feed_sent(10, flip, evt_delta);
  quiet(10);
  send_accept(0, 1, ++run);
  sent[nsent - 1].rc = run_rc;
  counter++;

  /* every credit and run entry back */
  quiet(SM_K + 3);
  feed_sent(nsent, flip, evt_delta);
  quiet(10);
  send_accept(0, 0, counter++);
  quiet(SM_K + 3);
  feed_sent(nsent, flip, evt_delta);
  return sm_failed() - before;
}

/* a run ends once a credit frees while two run entries are free */
static int runs_plain(int flip) {
  runs_start();
  int before = sm_failed();
  uint32_t counter = 0;
  for (int i = 0; i < 60; i++) send_accept(0, 0, counter++);
  send_accept(0, 1, counter++);
  send_accept(0, 1, counter++);
  quiet(SM_K + 3);
  feed_sent(1, flip, 0);
  quiet(10);
  send_accept(0, 0, counter++);
  send_accept(0, 1, counter++);
  quiet(SM_K + 3);
  feed_sent(nsent, flip, 0);
  return sm_failed() - before;
}

static void test_runs(void) {
  expect(runs_plain(-1) == 0, "61st accept of a stall lost, the first after a credit frees gets a window");
  expect(runs_through_reset(-1, 0) == 0,
         "a run continues its count through a reset with no run entry free and joins accepts after a credit frees");
  sm_set_verbose(-1);
  expect(runs_plain(60) > 0, "a window for the 61st accept of a stall is reported");
  expect(runs_plain(62) > 0, "a lost event after a credit freed with every run entry free is reported");
  expect(runs_plain(63) > 0, "a window while every credit is taken is reported");
  expect(runs_through_reset(65, -1) > 0, "a restarted count in a run that went on through a reset is reported");
  expect(runs_through_reset(64, 1) > 0, "a run count carried through a reset that ended the run is reported");
  expect(runs_through_reset(67, 0) > 0, "a window while a credit is free but no two run entries are is reported");
  expect(runs_through_reset(68, 0) > 0, "a lost event after the run ended is reported");
  sm_set_verbose(0);
}

/* coordinate conversion */

static uint32_t frame_pending[SM_FRAME_WORDS];
static int64_t frame_pending_w = -1;
static int flip_slot = -1;
static uint32_t flip_stub;

static void place(int64_t w, int link, uint32_t stub) {
  int k = 0;
  for (int i = 0; i < nplaced; i++)
    if (placed[i].w >= w_now - 4) placed[k++] = placed[i];
  nplaced = k;
  if (nplaced < PLACED) {
    placed[nplaced].w = w;
    placed[nplaced].link = link;
    placed[nplaced].stub = stub;
    nplaced++;
  }
}

static void set_slot_stub(uint32_t *fr, int slot, uint32_t stub) {
  for (int b = 0; b < 32; b++) {
    int bit = 37 * slot + b;
    uint32_t mask = 1u << (bit % 32);
    fr[bit / 32] = ((stub >> b) & 1) ? fr[bit / 32] | mask : fr[bit / 32] & ~mask;
  }
}

static uint32_t slot_stub(const uint32_t *fr, int slot) {
  uint32_t v = 0;
  for (int b = 0; b < 32; b++) {
    int bit = 37 * slot + b;
    v |= ((fr[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return v;
}

/* one crossing: placed words go into the new row, and the frame of the row before is checked; returns
   the failures of that frame */
static int coord_step(void) {
  step(0, 0);
  int64_t w = w_now - 1;
  for (int i = 0; i < nplaced; i++)
    if (placed[i].w == w) sm_row_set(w, placed[i].link, SM_ST_VALID, placed[i].stub, SM_OK_EXACT);
  int fails = 0;
  if (frame_pending_w == w - 1) {
    if (flip_slot >= 0) set_slot_stub(frame_pending, flip_slot, flip_stub);
    flip_slot = -1;
    int before = sm_failed();
    sm_frame(t_of(w), frame_pending);
    fails = sm_failed() - before;
  }
  frame_for_row(w, frame_pending);
  frame_pending_w = w;
  return fails;
}

static int coord_steps(int count) {
  int fails = 0;
  for (int i = 0; i < count; i++) fails += coord_step();
  return fails;
}

static void coord_load(int link, int64_t w) {
  for (int e = 0; e < SM_COORD_ENTRIES; e++) {
    uint16_t angle = (uint16_t)((link * 0x1F3 + e * 0x2B + 0x11) & 0xFFF);
    if (angle == 0xFFF) angle = 0x123;
    sm_coord_write(link, e, angle, w);
    coord_table[link][e] = angle;
    coord_double[link][e] = 0;
  }
}

/* a valid word of quality 15 at position e, so that link 0 takes slot 0 */
static uint32_t placed_stub(int e, uint32_t low) {
  return 0x6F800000u | ((uint32_t)(e >> 1) << 16) | ((uint32_t)(e & 1) << 14) | (low & 0x3FFFu);
}

static int status_at(int64_t w, uint32_t a, uint32_t b) {
  int n = sm_coord_status_candidates(w);
  if (b == 0xFFFFFFFFu) return n == 1 && sm_coord_status_candidate(0) == a;
  return n == 2 && ((sm_coord_status_candidate(0) == a && sm_coord_status_candidate(1) == b) ||
                    (sm_coord_status_candidate(0) == b && sm_coord_status_candidate(1) == a));
}

static void wait_pass(int64_t from) {
  while (w_now <= from + sm_coord_scrub_bound(from, w_now) + 2) coord_step();
}

static void test_coord_path(void) {
  uint32_t known;
  int fails = coord_steps(20);
  expect(fails == 0, "frames with conversion off carry the link words");

  /* slot formats */
  coord_load(3, w_now);
  sm_coord_enable(1u << 3, w_now);
  coord_on = 1u << 3;
  fails = coord_steps(2);
  int64_t w = w_now - 1;
  expect(coord_slot(3, 0xED5BD234u) == 0x6AAF1234u + ((uint32_t)(coord_table[3][0xB7] - 0xABC) << 14),
         "the test's own conversion of a hand-built word");
  coord_table[3][0xB7] = 0xABC;
  sm_coord_write(3, 0xB7, 0xABC, w_now);
  fails += coord_steps(1);
  w = w_now - 1;
  expect(sm_coord_slot_stub(w, 3, 0xED5BD234u, &known) == 0x6AAF1234u && known == 0xFFFFFFFFu,
         "a converted slot is {0, BC0, quality, angle, stub 13:0}");
  expect(sm_coord_slot_stub(w, 4, 0x6D5BD234u, &known) == 0xED5BD234u && known == 0xFFFFFFFFu,
         "a raw slot has bit 31 forced to 1");
  expect(sm_coord_slot_stub(w, 5, 0xED5BD234u, &known) == 0xED5BD234u, "a raw link word is unchanged");
  sm_coord_enable(1u << 5, w_now);
  expect(sm_coord_slot_stub(w_now, 5, 0xED5BD234u, &known) == (0x6800D234u & ~(0xFFFu << 14)) &&
             known == ~(0xFFFu << 14),
         "the angle of an entry never written is not known");
  sm_coord_enable(1u << 3, w_now);
  fails += coord_steps(20);
  expect(fails == 0, "frames with link 3 converted");

  /* raw forcing of a word with bit 31 clear, as pattern playback gives it */
  sm_coord_enable(0, w_now);
  coord_on = 0;
  place(w_now + 1, 0, 0x6FDBD234u);
  place(w_now + 2, 0, 0x6FDBD234u);
  fails = coord_steps(3);
  expect(fails == 0 && slot_stub(frame_pending, 0) == 0xEFDBD234u, "a raw slot of a word with bit 31 clear");
  flip_slot = 0;
  flip_stub = 0x6FDBD234u;
  expect(coord_step() > 0, "a raw slot with bit 31 clear is reported");

  /* enable change at a crossing */
  coord_load(0, w_now);
  fails = coord_steps(2);
  int e = 0x5A;
  int64_t S = w_now + 1;
  place(S - 1, 0, placed_stub(e, 0x0F0F));
  place(S, 0, placed_stub(e, 0x0F0F));
  fails += coord_steps(1);
  sm_coord_enable(1u, S);
  coord_on = 1u;
  fails += coord_steps(1);
  expect(slot_stub(frame_pending, 0) == (0x7C000F0Fu | (uint32_t)coord_table[0][e] << 14),
         "the row of the enable's crossing is converted");
  uint32_t raw_before = sm_coord_slot_stub(S - 1, 0, placed_stub(e, 0x0F0F), &known);
  expect(raw_before == (placed_stub(e, 0x0F0F) | 0x80000000u), "the row before the enable's crossing is raw");
  fails += coord_steps(1);
  expect(fails == 0, "frames around an enable change");
  place(w_now + 1, 0, placed_stub(e, 0x0F0F));
  place(w_now + 2, 0, placed_stub(e, 0x0F0F));
  coord_steps(1);
  S = w_now + 1;
  coord_steps(1);
  sm_coord_enable(0, S);
  flip_slot = 0;
  flip_stub = 0x7C000F0Fu | (uint32_t)coord_table[0][e] << 14;
  coord_on = 0;
  fails = coord_step();
  expect(fails == 0, "the row before the enable's crossing is still converted");
  flip_slot = 0;
  flip_stub = 0x7C000F0Fu | (uint32_t)coord_table[0][e] << 14;
  expect(coord_step() > 0, "a converted slot in the row of the crossing that turned conversion off is reported");
  sm_coord_enable(1u, w_now);
  coord_on = 1u;
  coord_steps(2);

  /* a write in the crossing of use: the row of that crossing takes the new angle */
  e = 0x3C;
  S = w_now + 1;
  place(S - 1, 0, placed_stub(e, 0x1111));
  place(S, 0, placed_stub(e, 0x1111));
  uint16_t old_angle = coord_table[0][e];
  coord_steps(1);
  sm_coord_write(0, e, 0x777, S);
  coord_table[0][e] = 0x777;
  flip_slot = 0;
  flip_stub = 0x7C001111u | 0x777u << 14;
  expect(coord_step() > 0, "the row before a write's crossing with the new angle is reported");
  uint32_t angle = 0;
  uint32_t seen = slot_stub(frame_pending, 0);
  fails = coord_steps(1);
  expect(fails == 0 && seen == (0x7C001111u | 0x777u << 14) &&
             sm_coord_angle(S - 1, 0, e, &angle) && angle == old_angle && sm_coord_angle(S, 0, e, &angle) &&
             angle == 0x777,
         "a write is used from the row of its crossing on");
  fails = coord_steps(2);

  /* a double error gives the reserved angle from the row that reads it */
  e = 0x81;
  S = w_now + 1;
  place(S - 1, 0, placed_stub(e, 0x2222));
  place(S, 0, placed_stub(e, 0x2222));
  fails += coord_steps(1);
  sm_coord_upset(0, e, 0x00003u, S);
  coord_double[0][e] = 1;
  fails += coord_steps(1);
  seen = slot_stub(frame_pending, 0);
  fails += coord_steps(1);
  expect(fails == 0 && seen == (0x7C002222u | 0xFFFu << 14) && sm_coord_angle(S, 0, e, &angle) &&
             angle == 0xFFF && sm_coord_angle(S - 1, 0, e, &angle) && angle == coord_table[0][e],
         "a double error converts to 0xFFF from the row of the upset on");
  uint32_t data, data_alt;
  int flag, flag_alt;
  int outcome = sm_coord_read(0, e, w_now - 1, &data, &flag, &data_alt, &flag_alt);
  expect(outcome == 1 && ((data == (coord_table[0][e] ^ 3u) && flag) || (data == 0xFFF && !flag)),
         "a double error reads as stored with bit 30, or as 0xFFF once scrubbed");
  int before = sm_failed();
  sm_coord_check_read(0, e, w_now - 1, coord_table[0][e] ^ 3u, 0);
  expect(sm_failed() == before + 1, "a double error read without bit 30 is reported");
  fails = coord_steps(4);
  expect(fails == 0, "frames after a double error");
}

static int counts_are(int64_t w, int cmin, int cmax, int umin, int umax) {
  int a, b, x, y;
  sm_coord_counts(w, &a, &b, &x, &y);
  return a == cmin && b == cmax && x == umin && y == umax;
}

static int read_at_is(int link, int entry, int64_t w, uint32_t data, int flag) {
  uint32_t d, da;
  int f, fa;
  return sm_coord_read(link, entry, w, &d, &f, &da, &fa) == 1 && d == data && f == flag;
}

/* the model follows the scrubber up to the crossing before the last one stepped */
static void step_through(int64_t w) {
  while (w_now <= w + 1) coord_step();
}

/* After a core reset the scrubber starts at entry 0 of table 0. With tables 0 to 2 enabled from crossing
   E and no slow-control access, position i (entry i / 3 of table i % 3) is read in crossing E + i plus
   the write-backs made before it, each write-back taking the free edge after its read. */
static void test_coord_scrub_order(void) {
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  memset(coord_double, 0, sizeof coord_double);
  global_offset = 0;
  nplaced = 0;
  frame_pending_w = -1;
  coord_on = 0;
  start_system();
  int fails = coord_steps(2);
  coord_load(0, w_now);
  coord_load(1, w_now);
  coord_load(2, w_now);
  fails += coord_steps(2);

  /* upsets while every table is disabled */
  int64_t U = w_now;
  sm_coord_upset(2, 0x05, 0x30000u, U);
  sm_coord_upset(1, 0x10, 1u << 15, U);
  sm_coord_upset(0, 0x40, 0x01001u, U);
  sm_coord_upset(2, 0x30, 1u << 2, U);
  coord_double[2][0x05] = 1;
  coord_double[0][0x40] = 1;
  fails += coord_steps(2);
  expect(read_at_is(1, 0x10, w_now, coord_table[1][0x10], 0), "a single error reads back corrected without bit 30");
  expect(read_at_is(2, 0x05, w_now, coord_table[2][0x05], 1),
         "a double error of two check bits reads back its angle with bit 30");
  expect(read_at_is(0, 0x40, w_now, coord_table[0][0x40] ^ 0x001u, 1),
         "a double error reads back as stored with bit 30");
  sm_coord_write(2, 0x30, 0x456, w_now);
  coord_table[2][0x30] = 0x456;
  fails += coord_steps(20);
  expect(counts_are(w_now - 1, 0, 0, 0, 0) && status_at(w_now - 1, 0, 0xFFFFFFFFu), "nothing is counted while disabled");

  int64_t E = w_now;
  sm_coord_enable(7u, E);
  coord_on = 7u;

  /* table 2 entry 5 is position 17, read in E + 17 and written back in E + 18 */
  step_through(E + 16);
  expect(counts_are(E + 16, 0, 0, 0, 0) && status_at(E + 16, 0, 0xFFFFFFFFu), "no count before the first read");
  step_through(E + 19);
  expect(counts_are(E + 19, 0, 0, 1, 1), "the double error of table 2 entry 5 counted in crossing E + 17");
  expect(status_at(w_now - 1, 0x80000205u, 0xFFFFFFFFu), "COORD_STATUS latches table 2 entry 5");
  expect(read_at_is(2, 0x05, E + 18, coord_table[2][0x05], 1) && read_at_is(2, 0x05, E + 19, 0xFFF, 0),
         "a read in the crossing of the write-back sees the word as stored, one after it the reserved angle");

  /* table 1 entry 0x10 is position 49, read in E + 50; table 0 entry 0x40 position 192, read in E + 194 */
  step_through(E + 51);
  expect(counts_are(E + 51, 0, 1, 1, 1) && counts_are(E + 49, 0, 0, 1, 1), "the single error read in E + 50");
  step_through(E + 193);
  expect(counts_are(E + 52, 1, 1, 1, 1) && counts_are(E + 193, 1, 1, 1, 1), "one single error counted once");
  step_through(E + 196);
  expect(counts_are(E + 196, 1, 1, 2, 2), "the double error of table 0 entry 0x40 read in E + 194");
  expect(status_at(w_now - 1, 0x80000205u, 0xFFFFFFFFu), "COORD_STATUS keeps the first double error in scrub order");
  expect(read_at_is(0, 0x40, E + 195, coord_table[0][0x40] ^ 0x001u, 1) && read_at_is(0, 0x40, E + 196, 0xFFF, 0) &&
             read_at_is(2, 0x30, E + 196, 0x456, 0),
         "the scrubbed double reads 0xFFF, the rewritten entry its new angle");
  int before = sm_failed();
  sm_coord_check(E + 196, 1, 2, 0x80000205u);
  expect(sm_failed() == before, "counters and COORD_STATUS as predicted");
  expect(sm_coord_check(E + 196, 0, 2, 0x80000205u) == 1 && sm_coord_check(E + 196, 1, 1, 0x80000205u) == 1 &&
             sm_coord_check(E + 196, 1, 2, 0x80000040u) == 1 && sm_coord_check(E + 196, 1, 2, 0) == 1,
         "a wrong counter or COORD_STATUS is reported");

  /* after a clear, of two double errors the one the scrubber reaches first is latched */
  sm_coord_status_clear(w_now);
  coord_steps(2);
  expect(status_at(w_now - 1, 0, 0xFFFFFFFFu), "nothing latched after the clear");
  int64_t U2 = w_now;
  int64_t i_first = U2 + 4 - E - 3, i_second = U2 + 8 - E - 3;
  int t1 = (int)(i_first % 3), e1 = (int)((i_first / 3) % 256), t2 = (int)(i_second % 3), e2 = (int)((i_second / 3) % 256);
  sm_coord_upset(t2, e2, 0x00006u, U2);
  sm_coord_upset(t1, e1, 0x00840u, U2);
  coord_double[t1][e1] = 1;
  coord_double[t2][e2] = 1;
  step_through(U2 + 11);
  expect(status_at(w_now - 1, 0x80000000u | (uint32_t)(t1 << 8) | (uint32_t)e1, 0xFFFFFFFFu),
         "the double error read first after the clear is latched");
  expect(counts_are(U2 + 11, 1, 1, 4, 4), "four uncorrectable in all");
  before = sm_failed();
  sm_coord_check(U2 + 11, 1, 4, 0x80000000u | (uint32_t)(t1 << 8) | (uint32_t)e1);
  expect(sm_failed() == before, "COORD_STATUS after the clear as predicted");

  /* a counter clear keeps the reads of the crossings after it */
  sm_coord_counters_clear(w_now);
  coord_steps(3);
  expect(counts_are(w_now - 1, 0, 0, 0, 0), "no counts after the clear");

  /* a slow-control read takes the free edge of its crossing, so every later read comes a crossing later */
  int64_t A = w_now;
  sm_reg_write(SEY_REG_COORD_ADDR, 0x00000000u, A, A);
  int64_t i3 = A + 3 - E - 5 - 1;
  int t3 = (int)(i3 % 3), e3 = (int)((i3 / 3) % 256);
  sm_coord_upset(t3, e3, 0x00011u, A);
  coord_double[t3][e3] = 1;
  step_through(A + 6);
  expect(counts_are(A + 4, 0, 0, 0, 1) && counts_are(A + 5, 0, 0, 1, 1),
         "the read after a slow-control access comes one crossing later");
  expect(fails == 0, "frames while tables are scrubbed");
}

/* A COORD_DATA read with auto-increment is not placed to a free edge, so the scrubber is no longer
   followed, and the counts and COORD_STATUS become bounds and candidates. */
static void test_coord_unfollowed(void) {
  int64_t S = w_now;
  sm_reg_write(SEY_REG_COORD_ADDR, 0x800000FEu, S, S);
  coord_step();
  int before = sm_failed();
  sm_coord_check_regs(0x800000FEu, coord_table[0][0xFE]);
  sm_coord_data_read(w_now);
  sm_coord_check_regs(0x800000FFu, coord_table[0][0xFF]);
  sm_coord_data_read(w_now);
  sm_coord_check_regs(0x80000100u, coord_table[1][0x00]);
  expect(sm_failed() == before, "COORD_ADDR auto-increments from entry 255 into the next table");

  sm_coord_status_clear(w_now);
  coord_step();
  int64_t u1 = w_now;
  sm_coord_upset(1, 0x91, 0x00006u, u1);
  sm_coord_upset(2, 0x06, 0x30000u, u1);
  coord_double[1][0x91] = 1;
  coord_double[2][0x06] = 1;
  int cmin, cmax, umin, umax;
  sm_coord_counts(w_now, &cmin, &cmax, &umin, &umax);
  expect(cmin == 0 && cmax == 0 && umin == 1 && umax == 3, "two double errors not yet certainly read count 0 to 2 more");
  expect(sm_coord_status_candidates(w_now) == 3, "COORD_STATUS may be 0 or either entry");
  wait_pass(u1);
  expect(status_at(w_now - 1, 0x80000191u, 0x80000206u), "two double errors in one pass leave both entries as candidates");
  expect(counts_are(w_now, 0, 0, 3, 3), "both counted after one pass");
  before = sm_failed();
  sm_coord_check(w_now, 0, 3, 0x80000040u);
  expect(sm_failed() == before + 1, "an entry never upset is reported");
  sm_coord_check(w_now, 0, 3, 0x80000206u);
  expect(sm_failed() == before + 1 && status_at(w_now - 1, 0x80000206u, 0xFFFFFFFFu), "the status seen settles the candidates");

  /* register read-back */
  sm_reg_write(SEY_REG_COORD_ADDR, 0x00000205u, w_now, w_now);
  sm_coord_check_regs(0x40000205u, coord_table[2][0x05]);
  expect(sm_failed() == before + 2, "a scrubbed double error read back with bit 30 is reported");
  sm_coord_check_regs(0x00000205u, 0xFFF);
  expect(sm_failed() == before + 2, "a scrubbed double error reads 0xFFF");
  coord_step();
  sm_reg_write(SEY_REG_COORD_ADDR, 0x80000200u, w_now, w_now);
  coord_steps(2);
  sm_reg_write(SEY_REG_COORD_DATA, 0xABCu, w_now, w_now);
  coord_table[2][0] = 0xABC;
  coord_steps(3);
  sm_coord_check_regs(0x80000201u, coord_table[2][1]);
  uint32_t angle;
  expect(sm_failed() == before + 2 && sm_coord_angle(w_now, 2, 0, &angle) && angle == 0xABC,
         "a COORD_DATA write lands at COORD_ADDR and steps on");
  sm_reg_write(SEY_REG_COORD_STATUS, 0x80000000u, w_now, w_now);
  expect(status_at(w_now, 0, 0xFFFFFFFFu), "a write of bit 31 clears COORD_STATUS");

  /* a table with entries never written cannot be predicted */
  sm_coord_enable(0x27u, w_now);
  coord_steps(2);
  before = sm_failed();
  sm_coord_check(w_now, 0, 3, 0);
  expect(sm_failed() == before + 1, "a scrubbed table the model does not know fails the check");
  sm_coord_enable(7u, w_now);
}

/* crossings with the strobe alone, no link words; a slip moves the strobe one cycle late, so the fourth
   crossing from it is stretched */
static int64_t fly_w, fly_t;

static void fly_steps(int count) {
  const uint8_t idle = sm_fcmd_encode(0, 0);
  for (int i = 0; i < count; i++, fly_t += CROSSING_PS) sm_crossing(fly_w++, fly_t, 1, idle);
}

static int counts_before(int64_t read, int uncorrectable) {
  return counts_are(read - 1, 0, 0, uncorrectable - 1, uncorrectable - 1) &&
         counts_are(read + 2, 0, 0, uncorrectable, uncorrectable);
}

/* A stretched crossing has one free edge like any other, so with one table enabled from crossing E and
   no access, entry i is read in E + i whether crossings in between are stretched or not. */
static void test_coord_stretch(void) {
  sm_init();
  sm_set_verbose(-1);
  fly_w = 0;
  fly_t = CROSSING_PS / 4;
  sm_core_reset(0, 0);
  fly_steps(4);
  sm_core_release(fly_w);
  fly_steps(10);
  for (int e = 0; e < SM_COORD_ENTRIES; e++) sm_coord_write(0, e, (uint32_t)(e * 7 + 1), fly_w);
  int64_t E = fly_w + 2;
  sm_coord_enable(1u, E);
  sm_coord_upset(0, 20, 0x00005u, E);
  sm_coord_upset(0, 60, 0x00300u, E);
  fly_steps(12);
  int link, entry, link_after, entry_after;
  expect(sm_coord_scrub_predict(E + 20, &link, &entry) && link == 0 && entry == 20 &&
             !sm_coord_scrub_predict(E + 21, &link_after, &entry_after) &&
             sm_coord_scrub_predict(E + 22, &link_after, &entry_after) && link_after == 0 && entry_after == 21,
         "the predicted reads leave the free edge after a double error to its write-back");
  fly_t += CROSSING_PS / 2;
  fly_steps(3);
  int64_t stretched = fly_w;
  fly_steps(20);
  expect(sm_phase_cycles(stretched) == 3 && sm_phase_cycles(stretched - 1) == 2 &&
             sm_phase_cycles(stretched + 1) == 2 && stretched < E + 20,
         "a strobe one cycle late stretches the fourth crossing");
  expect(counts_before(E + 20, 1), "a stretched crossing before the read makes one scrubber read");

  /* a write in a stretched crossing takes its free edge, and the auto-increment read the free edge of
     the next crossing */
  int64_t A = E + 40;
  fly_steps((int)(A - fly_w));
  sm_reg_write(SEY_REG_COORD_ADDR, 0x80000080u, A, A);
  fly_steps(4);
  fly_t += CROSSING_PS / 2;
  fly_steps(3);
  int64_t S = fly_w;
  sm_reg_write(SEY_REG_COORD_DATA, 0x555u, S, S);
  fly_steps(40);
  expect(sm_phase_cycles(S) == 3, "the write lands in a stretched crossing");
  expect(counts_before(E + 64, 2), "the address write, the data write and the read after it each take a free edge");
  uint32_t angle;
  expect(sm_coord_angle(S, 0, 0x80, &angle) && angle == 0x555 && sm_coord_addr_reg() == 0x80000081u,
         "the write in the stretched crossing lands at COORD_ADDR and steps on");
  int before = sm_failed();
  sm_coord_check(fly_w - 1, 0, 2, 0x80000014u);
  expect(sm_failed() == before, "COORD_STATUS latches the first double error over the stretched crossings");
  sm_set_verbose(0);
}

static void test_coord(void) {
  memset(stubs, 0, sizeof stubs);
  memset(st_override, 0, sizeof st_override);
  global_offset = 0;
  start_system();
  test_coord_path();
  test_coord_scrub_order();
  test_coord_unfollowed();
  /* the frame of the last row built with table 5 enabled is not counted */
  coord_step();
  int fails = coord_steps(4);
  expect(fails == 0, "frames after the register accesses");
  sm_core_reset(w_now, t_of(w_now));
  expect(sm_coord_enabled(w_now) == 0 && status_at(w_now, 0, 0xFFFFFFFFu) && counts_are(w_now, 0, 0, 0, 0),
         "a core reset clears COORD_ENABLE, COORD_STATUS and the table counters");
  coord_on = 0;
  nplaced = 0;
  frame_pending_w = -1;
}

/* outputs: restart counts, returns at the port handshake, two streams and flushes */

static int send_window(int64_t *T, uint32_t evt, uint32_t *f) {
  *T = w_now;
  int bx = (int)((w_now - bcr_w) % ORBIT);
  step(1, 0);
  quiet(SM_K + 3);
  return build_fragment(evt, bx, *T + SM_K - 128, 3, 128, 0, f);
}

static int feed_port(int port, const uint32_t *f, int n) {
  int fails = 0;
  for (int i = 0; i < n; i++) fails += sm_axis_word_port(port, f[i], i == n - 1, t_of(w_now));
  return fails;
}

static void test_restart_count(void) {
  runs_start();
  uint32_t f[300];
  int64_t T;
  int before = sm_failed();
  int rc_seen[6];
  /* Resync, event-counter reset, both in one crossing with an accept, and a wrap past 3 */
  static const int codes[6] = {0, 4, 3, 4, 3, 0};
  for (int i = 0; i < 6; i++) {
    if (codes[i]) step(0, codes[i]);
    int n = send_window(&T, i == 5 ? 1 : 0, f);
    rc_seen[i] = (int)((f[2] >> 14) & 3);
    feed(f, n);
  }
  expect(sm_failed() == before && sm_restart_count() == 0 && rc_seen[1] == 1 && rc_seen[3] == 3 && rc_seen[4] == 0,
         "restart count steps with every event-counter reset and Resync, modulo 4");
  /* an accept in the crossing of the reset takes the new count with event counter 0 */
  T = w_now;
  int bx = (int)((T - bcr_w) % ORBIT);
  step(1, 4);
  quiet(SM_K + 3);
  int n = build_fragment(0, bx, T + SM_K - 128, 3, 128, 0, f);
  expect(((f[2] >> 14) & 3) == 1, "the accept of a Resync crossing is built with count 1");
  before = sm_failed();
  feed(f, n);
  expect(sm_failed() == before, "an accept sharing its crossing with a Resync carries the new count");
  sm_set_verbose(-1);
  n = send_window(&T, 1, f);
  f[2] ^= 3u << 14;
  f[n - 2] ^= 3u << 26;
  reseal(f, n);
  before = sm_failed();
  feed(f, n);
  expect(sm_failed() > before, "a fragment with the restart count of another period is reported");
  sm_set_verbose(0);
  sm_core_reset(w_now, t_of(w_now));
  expect(sm_restart_count() == 0, "a core reset clears the restart count");
}

/* Sixty windows stall the output. The first fragment's last word is accepted in crossing X, so the
   accept of X - 1 is lost and the accept of X takes the credit returned in X. With returns placed
   anywhere near the fragment, a window for the accept of X - 1 would pass; it is reported now. */
static int returns_exact(int flip) {
  runs_start();
  int before = sm_failed();
  uint32_t counter = 0;
  for (int i = 0; i < 60; i++) send_accept(0, 0, counter++);
  quiet(SM_K + 3);
  send_accept(0, 1, counter++);
  send_accept(0, 0, counter++);
  /* fragment 0 ends in the crossing of the last accept */
  w_now--;
  feed_sent(1, flip, 0);
  w_now++;
  quiet(SM_K + 3);
  feed_sent(nsent, flip, 0);
  return sm_failed() - before;
}

static void test_returns(void) {
  expect(returns_exact(-1) == 0, "a credit returned in crossing X is taken by the accept of X, not of X - 1");
  sm_set_verbose(-1);
  expect(returns_exact(60) > 0, "a window for the accept one crossing before the return is reported");
  expect(returns_exact(61) > 0, "a lost event for the accept in the crossing of the return is reported");
  sm_set_verbose(0);
}

static void test_two_outputs(void) {
  runs_start();
  uint32_t f[8][300];
  int n[8];
  int64_t T;
  sm_reg_write(SEY_REG_OUTPUT_ENABLE, 3, w_now + 1, w_now + 1);
  quiet(4);
  /* alternate fragments, with a Resync and an event-counter reset between them */
  uint32_t evt = 0;
  for (int i = 0; i < 8; i++) {
    if (i == 3) step(0, 4), evt = 0;
    if (i == 5) step(0, 3), evt = 0;
    n[i] = send_window(&T, evt++, f[i]);
  }
  long merged = sm_stat(SM_STAT_MERGE_RULE);
  int before = sm_failed();
  for (int i = 1; i < 8; i += 2) feed_port(1, f[i], n[i]);
  expect(sm_failed() == before && sm_pending() == 4,
         "fragments of output 1 judged at once, the accepts of output 0 waiting for theirs");
  expect(sm_stat(SM_STAT_MERGE_RULE) == merged, "the merge waits for the fragments output 0 holds");
  for (int i = 0; i < 8; i += 2) feed_port(0, f[i], n[i]);
  expect(sm_failed() == before && sm_pending() == 0, "fragments taken in accept order across two outputs");
  expect(sm_stat(SM_STAT_MERGE_RULE) - merged >= 4 && sm_stat(SM_STAT_MERGE_WRONG) == 0,
         "the merge rule on restart count and event counter gives accept order");
  expect(sm_output_stat(0, SM_OUT_FRAGMENTS) == 4 && sm_output_stat(1, SM_OUT_FRAGMENTS) == 4,
         "four fragments on each output");

  /* a fragment twice, and two swapped on one output */
  sm_set_verbose(-1);
  for (int i = 0; i < 4; i++) n[i] = send_window(&T, evt++, f[i]);
  before = sm_failed();
  feed_port(0, f[0], n[0]);
  feed_port(1, f[0], n[0]);
  feed_port(1, f[1], n[1]);
  feed_port(0, f[3], n[3]);
  feed_port(0, f[2], n[2]);
  expect(sm_failed() > before, "a fragment sent twice, and two out of order on one output, are reported");
  sm_set_verbose(0);
}

/* Output 1 holds two fragments for good while output 0 sends more fragments than the model queues at
   one output, then output 1 is disabled and flushed */
static void test_stall(void) {
  runs_start();
  uint32_t f[300];
  int64_t T;
  sm_reg_write(SEY_REG_OUTPUT_ENABLE, 3, w_now + 1, w_now + 1);
  quiet(4);
  uint32_t evt = 0;
  for (int i = 0; i < 2; i++) send_window(&T, evt++, f);
  int before = sm_failed();
  long exact = sm_stat(SM_STAT_FRAGMENTS_EXACT);
  for (int i = 0; i < 1100; i++) {
    int n = send_window(&T, evt++, f);
    feed_port(0, f, n);
  }
  expect(sm_failed() == before && sm_pending() == 2 && sm_stat(SM_STAT_FRAGMENTS_EXACT) - exact == 1100,
         "fragments of output 0 judged exactly as they arrive while output 1 holds two");
  sm_reg_write(SEY_REG_OUTPUT_ENABLE, 1, w_now + 1, w_now + 1);
  quiet(2);
  sm_reg_write(SEY_REG_COMMAND, 1u << 8, w_now + 1, w_now + 1);
  quiet(2);
  sm_output_flushed(1, w_now - 1);
  int n = send_window(&T, evt++, f);
  feed_port(0, f, n);
  expect(sm_failed() == before && sm_pending() == 0 && sm_output_stat(1, SM_OUT_DROPPED) == 2 &&
             sm_output_stat(0, SM_OUT_FRAGMENTS) == 1101,
         "the two held by output 1 dropped by its flush, the rest received");
  sm_outputs_idle();
  expect(sm_failed() == before && sm_outputs_account() == 0, "every accept received or dropped after the stall");
}

/* Output 1 disabled and flushed while it holds two fragments: they are dropped, counted and their
   credits returned in the crossing the flush acted in */
static void test_flush(void) {
  runs_start();
  uint32_t f[6][300];
  int n[6];
  int64_t T;
  sm_reg_write(SEY_REG_OUTPUT_ENABLE, 3, w_now + 1, w_now + 1);
  quiet(4);
  for (int i = 0; i < 4; i++) n[i] = send_window(&T, (uint32_t)i, f[i]);
  int before = sm_failed();
  feed_port(0, f[0], n[0]);
  for (int i = 0; i < 3; i++) sm_axis_word_port(1, f[1][i], 0, t_of(w_now));
  sm_reg_write(SEY_REG_OUTPUT_ENABLE, 1, w_now + 1, w_now + 1);
  quiet(2);
  sm_reg_write(SEY_REG_COMMAND, 1u << 8, w_now + 1, w_now + 1);
  quiet(2);
  expect(sm_output_flush_pending(1), "a flush of a disabled output is taken");
  sm_output_flushed(1, w_now - 1);
  feed_port(0, f[2], n[2]);
  n[4] = send_window(&T, 4, f[4]);
  feed_port(0, f[4], n[4]);
  expect(sm_failed() == before && sm_pending() == 0 && sm_output_stat(1, SM_OUT_DROPPED) == 2,
         "two fragments of the flushed output dropped, one of them partly sent");
  before = sm_failed();
  sm_output_check_counters(1, 0, 2);
  sm_output_check_counters(0, 3, 0);
  expect(sm_failed() == before, "fragment and dropped counters as the model counts them");
  expect(sm_output_stat(0, SM_OUT_FRAGMENTS) + sm_output_stat(1, SM_OUT_FRAGMENTS) + sm_output_stat(1, SM_OUT_DROPPED) ==
             sm_stat(SM_STAT_ACCEPTS),
         "every accept received or dropped");

  /* a flush while the output is enabled is ignored, and a valid falling then is reported */
  sm_reg_write(SEY_REG_OUTPUT_ENABLE, 3, w_now + 1, w_now + 1);
  quiet(2);
  sm_reg_write(SEY_REG_COMMAND, 1u << 8, w_now + 1, w_now + 1);
  quiet(2);
  sm_set_verbose(-1);
  before = sm_failed();
  expect(!sm_output_flush_pending(1) && sm_output_flushed(1, w_now - 1) == 1 && sm_failed() == before + 1,
         "a flush of an enabled output is ignored");
  sm_set_verbose(0);

  /* fragments left behind a flush with the outputs idle are settled as dropped */
  n[5] = send_window(&T, 5, f[5]);
  sm_reg_write(SEY_REG_OUTPUT_ENABLE, 1, w_now + 1, w_now + 1);
  quiet(2);
  sm_reg_write(SEY_REG_COMMAND, 1u << 8, w_now + 1, w_now + 1);
  quiet(2);
  sm_output_flushed(1, w_now - 1);
  before = sm_failed();
  sm_outputs_idle();
  expect(sm_failed() == before && sm_pending() == 0 && sm_output_stat(1, SM_OUT_DROPPED) == 3,
         "a fragment held by a flushed output, with nothing after it, is dropped");
  expect(sm_outputs_account() == 0, "every accept received or dropped, in the model's account");
  n[0] = send_window(&T, 6, f[0]);
  sm_set_verbose(-1);
  sm_outputs_idle();
  expect(sm_outputs_account() > 0, "an accept with no fragment on either output is reported");
  sm_set_verbose(0);
}

int main(void) {
  test_prbs_predictor();
  test_prbs_checker();
  test_fcmd();
  test_crc();
  test_flywheel();
  test_system();
  test_ring();
  test_write_timing();
  test_guard();
  test_realign();
  test_realign_limit();
  test_marker_rule();
  test_slip_readmit();
  test_resync_search();
  test_restart_clean_time();
  test_order_slip();
  test_fifo_slip();
  test_spy();
  test_seu();
  test_runs();
  test_restart_count();
  test_returns();
  test_two_outputs();
  test_flush();
  test_coord();
  test_coord_stretch();
  test_stall();
  sm_report();
  printf("%d passed, %d failed\n", passed, failed + 0);
  return failed ? 1 : 0;
}
