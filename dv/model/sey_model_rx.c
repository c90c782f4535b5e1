#include "sey_model_rx.h"

#include <string.h>

#include "sey_model.h"
#include "sey_roc_regs.h"

typedef struct {
  int second;     /* the next word completes a pair */
  int word_phase; /* 0 pairs the words of one crossing, 1 the second word with the next first */
  int held_normal;
  int held_marker;
  int nondata;
  int both_wrong;
  int unset; /* no phase setting since the receive side restarted */
  int64_t moves;
  int64_t order_errors;
} rx_pairing_t;

/* A new order_slip reaches the receive side between three and four core cycles into its crossing, so
   a word sampled in that cycle may be judged with either value. */
static struct {
  int order_slip;
  int old_slip;
  int64_t old_until, new_from;
  int64_t either;
  rx_pairing_t link[SM_LINKS];
} x;

static int clamp_order_slip(uint32_t v) {
  int n = (int)(v & SEY_RX_ORDER_SLIP_MASK);
  return n ? n : 1;
}

void smr_init(void) {
  memset(&x, 0, sizeof x);
  x.order_slip = x.old_slip = clamp_order_slip(SEY_RX_CONTROL_RESET);
}

void smr_core_reset(void) {
  x.order_slip = x.old_slip = clamp_order_slip(SEY_RX_CONTROL_RESET);
  x.old_until = x.new_from = 0;
}

void smr_rx_reset(int link) {
  if (link < 0 || link >= SM_LINKS) return;
  x.link[link].unset = 1;
}

/* crossing_start_ps is the start of the crossing in which the write takes effect */
void smr_reg_write(int addr, uint32_t value, int64_t crossing_start_ps, int64_t cycle_ps) {
  if (addr != SEY_REG_RX_CONTROL) return;
  x.old_slip = x.order_slip;
  x.order_slip = clamp_order_slip(value);
  x.old_until = crossing_start_ps + 3 * cycle_ps;
  x.new_from = crossing_start_ps + 4 * cycle_ps;
}

int64_t smr_either(void) { return x.either; }

int smr_order_slip(void) { return x.order_slip; }
int64_t smr_moves(int link) { return (link >= 0 && link < SM_LINKS) ? x.link[link].moves : 0; }
int64_t smr_order_errors(int link) { return (link >= 0 && link < SM_LINKS) ? x.link[link].order_errors : 0; }
int smr_misplaced(int link) { return (link >= 0 && link < SM_LINKS) ? x.link[link].word_phase : 0; }

/* one word at position pos of its crossing (0 first, 1 second) into the pairing; returns 1 when it
   moves the word phase, 2 when it is the first setting after a receive restart and may move it */
static int word(rx_pairing_t *r, int marker, int status, int pos, int64_t t_pin) {
  int normal = status == SM_RX_NORMAL;
  if (status == SM_RX_LOS || status == SM_RX_IDLE || status == SM_RX_CEXT) {
    r->nondata = 1;
    return 0;
  }

  /* the first normal word after a non-data period sets the phase from its marker */
  if (normal && r->nondata) {
    int was = r->word_phase;
    int unset = r->unset;
    r->unset = 0;
    r->nondata = 0;
    r->both_wrong = 0;
    r->held_normal = 1;
    r->held_marker = marker;
    r->second = marker;
    r->word_phase = marker ? pos : pos ^ 1;
    if (r->word_phase == was) return unset ? 2 : 0;
    r->moves++;
    return 1;
  }

  if (!r->second) {
    r->held_normal = normal;
    r->held_marker = marker;
    r->second = 1;
    return 0;
  }
  r->second = 0;
  if ((r->held_normal && r->held_marker != 1) || (normal && marker != 0)) r->order_errors++;
  if (!(r->held_normal && normal) || r->held_marker == 1 || marker == 0) {
    r->both_wrong = 0;
    return 0;
  }
  int threshold = t_pin <= x.old_until ? x.old_slip : x.order_slip;
  ++r->both_wrong;
  if (t_pin > x.old_until && t_pin <= x.new_from && (r->both_wrong >= x.old_slip) != (r->both_wrong >= x.order_slip))
    x.either++;
  if (r->both_wrong < threshold) return 0;

  /* the word that completes the count carries marker 1 and opens the next pair */
  r->both_wrong = 0;
  r->held_normal = 1;
  r->held_marker = 1;
  r->second = 1;
  r->unset = 0;
  r->word_phase = pos;
  r->moves++;
  return 1;
}

/* t_pin_ps samples the second word, the first a core cycle earlier */
int smr_push(int link, uint32_t stub, int st0, int st1, int64_t t_pin_ps, int64_t cycle_ps) {
  if (link < 0 || link >= SM_LINKS) return 0;
  rx_pairing_t *r = &x.link[link];
  int first = word(r, (int)((stub >> 31) & 1), st0, 0, t_pin_ps - cycle_ps);
  int second = word(r, (int)((stub >> 15) & 1), st1, 1, t_pin_ps);
  return first == 1 || second == 1 ? 1 : first > second ? first : second;
}
