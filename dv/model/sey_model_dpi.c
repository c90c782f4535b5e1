#include "sey_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static uint32_t link_status[SM_LINKS];

void smd_link_status(int link, uint32_t value) {
  if (link >= 0 && link < SM_LINKS) link_status[link] = value;
}

int smd_align(int64_t w, uint32_t align_reference, uint32_t link_masked, int64_t disc_lo, int64_t disc_hi) {
  return sm_align(w, align_reference, link_status, link_masked, disc_lo, disc_hi);
}

int smd_frame(int64_t t_edge_ps, uint32_t w0, uint32_t w1, uint32_t w2, uint32_t w3, uint32_t w4) {
  uint32_t frame[SM_FRAME_WORDS] = {w0, w1, w2, w3, w4};
  return sm_frame(t_edge_ps, frame);
}

void smd_latency(int link, double *lat_min, double *lat_max, int64_t *count) {
  long c = 0;
  sm_latency(link, lat_min, lat_max, &c);
  *count = c;
}

int64_t smd_stat(int which) { return sm_stat(which); }

int64_t smd_output_stat(int port, int which) { return sm_output_stat(port, which); }

int64_t smd_last_shadow_apply(void) {
  int64_t w = -1;
  sm_last_shadow_apply(&w);
  return w;
}

#ifdef __cplusplus
}
#endif
