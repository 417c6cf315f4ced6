#include "abj_model_turbo.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

/* QPP TABLE
   36.212 Table 5.1.3-3, the same rows as dv/scripts/lte_qpp.py. */
static const int16_t qpp_table[ABJ_TURBO_SIZES][3] = {
    {40, 3, 10},      {48, 7, 12},      {56, 19, 42},     {64, 7, 16},      {72, 7, 18},
    {80, 11, 20},     {88, 5, 22},      {96, 11, 24},     {104, 7, 26},     {112, 41, 84},
    {120, 103, 90},   {128, 15, 32},    {136, 9, 34},     {144, 17, 108},   {152, 9, 38},
    {160, 21, 120},   {168, 101, 84},   {176, 21, 44},    {184, 57, 46},    {192, 23, 48},
    {200, 13, 50},    {208, 27, 52},    {216, 11, 36},    {224, 27, 56},    {232, 85, 58},
    {240, 29, 60},    {248, 33, 62},    {256, 15, 32},    {264, 17, 198},   {272, 33, 68},
    {280, 103, 210},  {288, 19, 36},    {296, 19, 74},    {304, 37, 76},    {312, 19, 78},
    {320, 21, 120},   {328, 21, 82},    {336, 115, 84},   {344, 193, 86},   {352, 21, 44},
    {360, 133, 90},   {368, 81, 46},    {376, 45, 94},    {384, 23, 48},    {392, 243, 98},
    {400, 151, 40},   {408, 155, 102},  {416, 25, 52},    {424, 51, 106},   {432, 47, 72},
    {440, 91, 110},   {448, 29, 168},   {456, 29, 114},   {464, 247, 58},   {472, 29, 118},
    {480, 89, 180},   {488, 91, 122},   {496, 157, 62},   {504, 55, 84},    {512, 31, 64},
    {528, 17, 66},    {544, 35, 68},    {560, 227, 420},  {576, 65, 96},    {592, 19, 74},
    {608, 37, 76},    {624, 41, 234},   {640, 39, 80},    {656, 185, 82},   {672, 43, 252},
    {688, 21, 86},    {704, 155, 44},   {720, 79, 120},   {736, 139, 92},   {752, 23, 94},
    {768, 217, 48},   {784, 25, 98},    {800, 17, 80},    {816, 127, 102},  {832, 25, 52},
    {848, 239, 106},  {864, 17, 48},    {880, 137, 110},  {896, 215, 112},  {912, 29, 114},
    {928, 15, 58},    {944, 147, 118},  {960, 29, 60},    {976, 59, 122},   {992, 65, 124},
    {1008, 55, 84},   {1024, 31, 64},   {1056, 17, 66},   {1088, 171, 204}, {1120, 67, 140},
    {1152, 35, 72},   {1184, 19, 74},   {1216, 39, 76},   {1248, 19, 78},   {1280, 199, 240},
    {1312, 21, 82},   {1344, 211, 252}, {1376, 21, 86},   {1408, 43, 88},   {1440, 149, 60},
    {1472, 45, 92},   {1504, 49, 846},  {1536, 71, 48},   {1568, 13, 28},   {1600, 17, 80},
    {1632, 25, 102},  {1664, 183, 104}, {1696, 55, 954},  {1728, 127, 96},  {1760, 27, 110},
    {1792, 29, 112},  {1824, 29, 114},  {1856, 57, 116},  {1888, 45, 354},  {1920, 31, 120},
    {1952, 59, 610},  {1984, 185, 124}, {2016, 113, 420}, {2048, 31, 64},   {2112, 17, 66},
    {2176, 171, 136}, {2240, 209, 420}, {2304, 253, 216}, {2368, 367, 444}, {2432, 265, 456},
    {2496, 181, 468}, {2560, 39, 80},   {2624, 27, 164},  {2688, 127, 504}, {2752, 143, 172},
    {2816, 43, 88},   {2880, 29, 300},  {2944, 45, 92},   {3008, 157, 188}, {3072, 47, 96},
    {3136, 13, 28},   {3200, 111, 240}, {3264, 443, 204}, {3328, 51, 104},  {3392, 51, 212},
    {3456, 451, 192}, {3520, 257, 220}, {3584, 57, 336},  {3648, 313, 228}, {3712, 271, 232},
    {3776, 179, 236}, {3840, 331, 120}, {3904, 363, 244}, {3968, 375, 248}, {4032, 127, 168},
    {4096, 31, 64},   {4160, 33, 130},  {4224, 43, 264},  {4288, 33, 134},  {4352, 477, 408},
    {4416, 35, 138},  {4480, 233, 280}, {4544, 357, 142}, {4608, 337, 480}, {4672, 37, 146},
    {4736, 71, 444},  {4800, 71, 120},  {4864, 37, 152},  {4928, 39, 462},  {4992, 127, 234},
    {5056, 39, 158},  {5120, 39, 80},   {5184, 31, 96},   {5248, 113, 902}, {5312, 41, 166},
    {5376, 251, 336}, {5440, 43, 170},  {5504, 21, 86},   {5568, 43, 174},  {5632, 45, 176},
    {5696, 45, 178},  {5760, 161, 120}, {5824, 89, 182},  {5888, 323, 184}, {5952, 47, 186},
    {6016, 23, 94},   {6080, 47, 190},  {6144, 263, 480}};

int abj_model_turbo_size(int index) {
  if (index < 0 || index >= ABJ_TURBO_SIZES) return 0;
  return qpp_table[index][0];
}

int abj_model_turbo_qpp(int k, int *f1, int *f2) {
  for (int i = 0; i < ABJ_TURBO_SIZES; i++) {
    if (qpp_table[i][0] != k) continue;
    if (f1 != NULL) *f1 = qpp_table[i][1];
    if (f2 != NULL) *f2 = qpp_table[i][2];
    return ABJ_TURBO_OK;
  }
  return ABJ_TURBO_EARG;
}

int abj_model_turbo_pi(int k, int f1, int f2, int i) {
  int64_t kk = k;
  int64_t ii = i;
  return (int)(((int64_t)f1 * ii % kk + (int64_t)f2 * ii % kk * ii % kk) % kk);
}

/* CRC */

static int crc_poly(int crc_sel, uint32_t *poly) {
  if (crc_sel == ABJ_TURBO_CRC_24A) {
    *poly = 0x864CFBu;
  } else if (crc_sel == ABJ_TURBO_CRC_24B) {
    *poly = 0x800063u;
  } else {
    return ABJ_TURBO_EARG;
  }
  return ABJ_TURBO_OK;
}

uint32_t abj_model_turbo_crc(int crc_sel, const uint8_t *bits, int len) {
  uint32_t poly;
  uint32_t reg = 0;
  if (crc_poly(crc_sel, &poly) != ABJ_TURBO_OK || bits == NULL) return 0xFFFFFFFFu;
  for (int i = 0; i < len; i++) {
    uint32_t top = ((reg >> 23) & 1u) ^ (bits[i] & 1u);
    reg = (reg << 1) & 0xFFFFFFu;
    if (top) reg ^= poly;
  }
  return reg;
}

int abj_model_turbo_crc_attach(int crc_sel, uint8_t *bits, int len) {
  uint32_t poly;
  if (crc_poly(crc_sel, &poly) != ABJ_TURBO_OK || bits == NULL || len < 24)
    return ABJ_TURBO_EARG;
  uint32_t parity = abj_model_turbo_crc(crc_sel, bits, len - 24);
  for (int i = 0; i < 24; i++) bits[len - 24 + i] = (uint8_t)((parity >> (23 - i)) & 1u);
  return ABJ_TURBO_OK;
}

/* TRELLIS
   State s = s1 + 2 s2 + 4 s3, s1 the newest register. */

static int trellis_next[ABJ_TURBO_STATES][2];
static int trellis_parity[ABJ_TURBO_STATES][2];
static int trellis_ready;

static void trellis_build(void) {
  if (trellis_ready) return;
  for (int s = 0; s < ABJ_TURBO_STATES; s++) {
    int s1 = s & 1;
    int s2 = (s >> 1) & 1;
    int s3 = (s >> 2) & 1;
    for (int u = 0; u < 2; u++) {
      int a = u ^ s2 ^ s3;
      trellis_parity[s][u] = a ^ s1 ^ s3;
      trellis_next[s][u] = a | s1 << 1 | s2 << 2;
    }
  }
  trellis_ready = 1;
}

static int tail_input(int s) { return ((s >> 1) ^ (s >> 2)) & 1; }

/* ENCODER */

static void rsc_encode(const uint8_t *in, int k, uint8_t *x, uint8_t *z) {
  int state = 0;
  for (int i = 0; i < k; i++) {
    int u = in[i] & 1;
    x[i] = (uint8_t)u;
    z[i] = (uint8_t)trellis_parity[state][u];
    state = trellis_next[state][u];
  }
  for (int i = k; i < k + ABJ_TURBO_TAIL; i++) {
    int u = tail_input(state);
    x[i] = (uint8_t)u;
    z[i] = (uint8_t)trellis_parity[state][u];
    state = trellis_next[state][u];
  }
}

int abj_model_turbo_encode(int k, int f1, int f2, const uint8_t *bits, uint8_t *d0,
                           uint8_t *d1, uint8_t *d2) {
  if (abj_model_turbo_qpp(k, NULL, NULL) != ABJ_TURBO_OK || bits == NULL || d0 == NULL ||
      d1 == NULL || d2 == NULL)
    return ABJ_TURBO_EARG;
  trellis_build();
  uint8_t *work = (uint8_t *)malloc((size_t)(5 * (k + ABJ_TURBO_TAIL)));
  if (work == NULL) return ABJ_TURBO_EMEM;
  uint8_t *second = work;
  uint8_t *x = second + k + ABJ_TURBO_TAIL;
  uint8_t *z = x + k + ABJ_TURBO_TAIL;
  uint8_t *xi = z + k + ABJ_TURBO_TAIL;
  uint8_t *zi = xi + k + ABJ_TURBO_TAIL;
  for (int i = 0; i < k; i++) second[i] = bits[abj_model_turbo_pi(k, f1, f2, i)] & 1u;
  rsc_encode(bits, k, x, z);
  rsc_encode(second, k, xi, zi);
  for (int i = 0; i < k; i++) {
    d0[i] = x[i];
    d1[i] = z[i];
    d2[i] = zi[i];
  }

  /* tail bits, 36.212 section 5.1.3.2.2 */
  d0[k] = x[k];
  d0[k + 1] = z[k + 1];
  d0[k + 2] = xi[k];
  d0[k + 3] = zi[k + 1];
  d1[k] = z[k];
  d1[k + 1] = x[k + 2];
  d1[k + 2] = zi[k];
  d1[k + 3] = xi[k + 2];
  d2[k] = x[k + 1];
  d2[k + 1] = z[k + 2];
  d2[k + 2] = xi[k + 1];
  d2[k + 3] = zi[k + 2];
  free(work);
  return ABJ_TURBO_OK;
}

/* DECODER STATE
   Every value is held as a double. In fixed point they are integers far
   below 2^53, so the arithmetic is exact and both modes share one schedule. */

typedef struct {
  int position;
  int row;
  int lane;
  double ls;
  double lp;
  double la;
  double e;
  double le;
  double lambda;
  int hard;
} step_t;

typedef double vec_t[ABJ_TURBO_STATES];

struct abj_model_turbo {
  int ready;
  int fixed;
  int k;
  int f1;
  int f2;
  int scale;
  int segments;
  int window;
  int m;
  int windows;
  int half;
  int ran[2];
  int *pi;
  double *ls;         /* natural position */
  double *lp[2];      /* by decoder step */
  double tail_sys[2][ABJ_TURBO_TAIL];
  double tail_par[2][ABJ_TURBO_TAIL];
  double *le[2];      /* Le1, Le2 by natural position */
  uint8_t *hard;      /* natural position */
  step_t *steps;      /* by decoder step */
  vec_t *alpha;       /* alpha_k of decoder step k */
  vec_t *beta;        /* beta_(k+1) of decoder step k */
  vec_t *alpha_start[2];  /* [segment] */
  vec_t *beta_start[2];   /* [segment * windows + window] */
  vec_t *alpha_next;
  vec_t *beta_next;
  int64_t spread;
  int64_t beta_rel;
};

abj_model_turbo_t *abj_model_turbo_new(void) {
  return (abj_model_turbo_t *)calloc(1, sizeof(abj_model_turbo_t));
}

static void release(abj_model_turbo_t *turbo) {
  free(turbo->pi);
  free(turbo->ls);
  free(turbo->hard);
  free(turbo->steps);
  free(turbo->alpha);
  free(turbo->beta);
  free(turbo->alpha_next);
  free(turbo->beta_next);
  for (int d = 0; d < 2; d++) {
    free(turbo->lp[d]);
    free(turbo->le[d]);
    free(turbo->alpha_start[d]);
    free(turbo->beta_start[d]);
  }
  memset(turbo, 0, sizeof(*turbo));
}

void abj_model_turbo_free(abj_model_turbo_t *turbo) {
  if (turbo == NULL) return;
  release(turbo);
  free(turbo);
}

static double sat(double x, double limit) { return x > limit ? limit : (x < -limit ? -limit : x); }

/* Allocates and fills everything but the channel values. */
static int setup(abj_model_turbo_t *turbo, const abj_model_turbo_cfg_t *cfg, int fixed) {
  if (turbo == NULL || cfg == NULL) return ABJ_TURBO_EARG;
  release(turbo);
  int k = cfg->k;
  int segments = cfg->segments ? cfg->segments : ABJ_TURBO_SISOS;
  int window = cfg->window ? cfg->window : ABJ_TURBO_WINDOW;
  if (abj_model_turbo_qpp(k, NULL, NULL) != ABJ_TURBO_OK) return ABJ_TURBO_EARG;
  if (segments < 1 || k % segments != 0 || window < 1) return ABJ_TURBO_EARG;
  if (cfg->ext_scale < 0 || cfg->ext_scale > 15) return ABJ_TURBO_EARG;
  if (cfg->f1 < 0 || cfg->f2 < 0) return ABJ_TURBO_EARG;
  trellis_build();
  turbo->fixed = fixed;
  turbo->k = k;
  turbo->f1 = cfg->f1;
  turbo->f2 = cfg->f2;
  turbo->scale = cfg->ext_scale ? cfg->ext_scale : 16;
  turbo->segments = segments;
  turbo->window = window;
  turbo->m = k / segments;
  turbo->windows = (turbo->m + window - 1) / window;

  size_t n = (size_t)k;
  size_t starts = (size_t)segments * (size_t)turbo->windows;
  turbo->pi = (int *)malloc(n * sizeof(int));
  turbo->ls = (double *)calloc(n, sizeof(double));
  turbo->hard = (uint8_t *)calloc(n, 1);
  turbo->steps = (step_t *)calloc(n, sizeof(step_t));
  turbo->alpha = (vec_t *)calloc(n, sizeof(vec_t));
  turbo->beta = (vec_t *)calloc(n, sizeof(vec_t));
  turbo->alpha_next = (vec_t *)calloc((size_t)segments, sizeof(vec_t));
  turbo->beta_next = (vec_t *)calloc(starts, sizeof(vec_t));
  int ok = turbo->pi && turbo->ls && turbo->hard && turbo->steps && turbo->alpha &&
           turbo->beta && turbo->alpha_next && turbo->beta_next;
  for (int d = 0; d < 2; d++) {
    turbo->lp[d] = (double *)calloc(n, sizeof(double));
    turbo->le[d] = (double *)calloc(n, sizeof(double));
    turbo->alpha_start[d] = (vec_t *)calloc((size_t)segments, sizeof(vec_t));
    turbo->beta_start[d] = (vec_t *)calloc(starts, sizeof(vec_t));
    ok = ok && turbo->lp[d] && turbo->le[d] && turbo->alpha_start[d] && turbo->beta_start[d];
  }
  if (!ok) {
    release(turbo);
    return ABJ_TURBO_EMEM;
  }
  for (int i = 0; i < k; i++) turbo->pi[i] = abj_model_turbo_pi(k, cfg->f1, cfg->f2, i);
  return ABJ_TURBO_OK;
}

/* Channel values in place: natural systematic, parity by decoder step, tails. */
static void place_inputs(abj_model_turbo_t *turbo, const double *d0, const double *d1,
                         const double *d2) {
  int k = turbo->k;
  for (int i = 0; i < k; i++) {
    turbo->ls[i] = d0[i];
    turbo->lp[0][i] = d1[i];
    turbo->lp[1][i] = d2[i];
  }
  const double *enc1[3][2] = {{&d0[k], &d1[k]}, {&d2[k], &d0[k + 1]}, {&d1[k + 1], &d2[k + 1]}};
  const double *enc2[3][2] = {
      {&d0[k + 2], &d1[k + 2]}, {&d2[k + 2], &d0[k + 3]}, {&d1[k + 3], &d2[k + 3]}};
  for (int i = 0; i < ABJ_TURBO_TAIL; i++) {
    turbo->tail_sys[0][i] = *enc1[i][0];
    turbo->tail_par[0][i] = *enc1[i][1];
    turbo->tail_sys[1][i] = *enc2[i][0];
    turbo->tail_par[1][i] = *enc2[i][1];
  }
  turbo->ready = 1;
}

int abj_model_turbo_init(abj_model_turbo_t *turbo, const abj_model_turbo_cfg_t *cfg,
                         const int8_t *d0, const int8_t *d1, const int8_t *d2) {
  if (d0 == NULL || d1 == NULL || d2 == NULL) return ABJ_TURBO_EARG;
  int status = setup(turbo, cfg, 1);
  if (status != ABJ_TURBO_OK) return status;
  size_t n = (size_t)ABJ_TURBO_STREAM(turbo->k);
  double *values = (double *)malloc(3 * n * sizeof(double));
  if (values == NULL) {
    release(turbo);
    return ABJ_TURBO_EMEM;
  }
  for (size_t i = 0; i < n; i++) {
    values[i] = sat(d0[i], ABJ_TURBO_IN_MAX);
    values[n + i] = sat(d1[i], ABJ_TURBO_IN_MAX);
    values[2 * n + i] = sat(d2[i], ABJ_TURBO_IN_MAX);
  }
  place_inputs(turbo, values, values + n, values + 2 * n);
  free(values);
  return ABJ_TURBO_OK;
}

int abj_model_turbo_init_float(abj_model_turbo_t *turbo, const abj_model_turbo_cfg_t *cfg,
                               const double *d0, const double *d1, const double *d2) {
  if (d0 == NULL || d1 == NULL || d2 == NULL) return ABJ_TURBO_EARG;
  int status = setup(turbo, cfg, 0);
  if (status != ABJ_TURBO_OK) return status;
  place_inputs(turbo, d0, d1, d2);
  return ABJ_TURBO_OK;
}

/* HALF-ITERATION */

static void track_spread(abj_model_turbo_t *turbo, const double *v) {
  if (!turbo->fixed) return;
  double lo = v[0];
  double hi = v[0];
  for (int s = 1; s < ABJ_TURBO_STATES; s++) {
    if (v[s] < lo) lo = v[s];
    if (v[s] > hi) hi = v[s];
  }
  if ((int64_t)(hi - lo) > turbo->spread) turbo->spread = (int64_t)(hi - lo);
}

static void track_beta_rel(abj_model_turbo_t *turbo, const double *v) {
  if (!turbo->fixed) return;
  for (int s = 1; s < ABJ_TURBO_STATES; s++) {
    int64_t rel = (int64_t)fabs(v[s] - v[0]);
    if (rel > turbo->beta_rel) turbo->beta_rel = rel;
  }
}

static double gamma_of(int s, int u, double ls_la, double lp) {
  return (u == 0 ? ls_la : 0.0) + (trellis_parity[s][u] == 0 ? lp : 0.0);
}

static void tail_beta(const abj_model_turbo_t *turbo, int decoder, double *beta) {
  vec_t next;
  for (int s = 0; s < ABJ_TURBO_STATES; s++) next[s] = 0.0;
  for (int i = ABJ_TURBO_TAIL - 1; i >= 0; i--) {
    for (int s = 0; s < ABJ_TURBO_STATES; s++) {
      int u = tail_input(s);
      beta[s] = gamma_of(s, u, turbo->tail_sys[decoder][i], turbo->tail_par[decoder][i]) +
                next[trellis_next[s][u]];
    }
    memcpy(next, beta, sizeof(next));
  }
}

/* Inputs of decoder step k. */
static void step_inputs(abj_model_turbo_t *turbo, int decoder, int k, step_t *step) {
  int position = decoder == 0 ? k : turbo->pi[k];
  step->position = position;
  step->row = position % turbo->m;
  step->lane = position / turbo->m;
  if (decoder == 0) {
    step->row = k % turbo->m;
    step->lane = k / turbo->m;
  }
  step->ls = turbo->ls[position];
  step->lp = turbo->lp[decoder][k];
  step->la = turbo->le[1 - decoder][position];
}

static void run_segment(abj_model_turbo_t *turbo, int decoder, int segment) {
  int m = turbo->m;
  int base = segment * m;
  int first = !turbo->ran[decoder];
  int last_segment = segment == turbo->segments - 1;
  for (int t = 0; t < m; t++) step_inputs(turbo, decoder, base + t, &turbo->steps[base + t]);

  /* beta, window by window */
  for (int w = 0; w < turbo->windows; w++) {
    int start = w * turbo->window;
    int end = start + turbo->window < m ? start + turbo->window : m;
    vec_t beta;
    if (last_segment && end == m) {
      tail_beta(turbo, decoder, beta);
    } else if (first) {
      memset(beta, 0, sizeof(beta));
    } else if (end == m) {
      memcpy(beta, turbo->beta_start[decoder][(segment + 1) * turbo->windows], sizeof(beta));
    } else {
      memcpy(beta, turbo->beta_start[decoder][segment * turbo->windows + w + 1], sizeof(beta));
    }
    track_spread(turbo, beta);
    for (int t = end - 1; t >= start; t--) {
      step_t *step = &turbo->steps[base + t];
      memcpy(turbo->beta[base + t], beta, sizeof(beta));
      vec_t prev;
      for (int s = 0; s < ABJ_TURBO_STATES; s++) {
        double b0 = gamma_of(s, 0, step->ls + step->la, step->lp) + beta[trellis_next[s][0]];
        double b1 = gamma_of(s, 1, step->ls + step->la, step->lp) + beta[trellis_next[s][1]];
        prev[s] = b0 > b1 ? b0 : b1;
      }
      memcpy(beta, prev, sizeof(beta));
      track_spread(turbo, beta);
    }
    memcpy(turbo->beta_next[segment * turbo->windows + w], beta, sizeof(beta));
    track_beta_rel(turbo, beta);
  }

  /* alpha and outputs */
  vec_t alpha;
  if (segment == 0) {
    double excluded = turbo->fixed ? -(double)ABJ_TURBO_METRIC_INF : -1e9;
    for (int s = 0; s < ABJ_TURBO_STATES; s++) alpha[s] = s == 0 ? 0.0 : excluded;
  } else if (first) {
    memset(alpha, 0, sizeof(alpha));
  } else {
    memcpy(alpha, turbo->alpha_start[decoder][segment], sizeof(alpha));
  }
  track_spread(turbo, alpha);
  for (int t = 0; t < m; t++) {
    step_t *step = &turbo->steps[base + t];
    const double *beta = turbo->beta[base + t];
    memcpy(turbo->alpha[base + t], alpha, sizeof(alpha));
    double lambda_u[2] = {-INFINITY, -INFINITY};
    vec_t next;
    for (int s = 0; s < ABJ_TURBO_STATES; s++) next[s] = -INFINITY;
    for (int s = 0; s < ABJ_TURBO_STATES; s++) {
      for (int u = 0; u < 2; u++) {
        int to = trellis_next[s][u];
        double parity = trellis_parity[s][u] == 0 ? step->lp : 0.0;
        double total = alpha[s] + parity + beta[to];
        if (total > lambda_u[u]) lambda_u[u] = total;
        double path = alpha[s] + gamma_of(s, u, step->ls + step->la, step->lp);
        if (path > next[to]) next[to] = path;
      }
    }
    step->e = lambda_u[0] - lambda_u[1];
    if (turbo->fixed) {
      step->le = sat(floor(step->e * turbo->scale / 16.0), ABJ_TURBO_EXT_MAX);
    } else {
      step->le = step->e * turbo->scale / 16.0;
    }
    step->lambda = step->ls + step->la + step->e;
    step->hard = step->lambda < 0;
    memcpy(alpha, next, sizeof(alpha));
    track_spread(turbo, alpha);
  }
  if (!last_segment) memcpy(turbo->alpha_next[segment + 1], alpha, sizeof(alpha));
}

int abj_model_turbo_half_iteration(abj_model_turbo_t *turbo) {
  if (turbo == NULL || !turbo->ready) return ABJ_TURBO_ESTATE;
  int decoder = turbo->half % 2;
  for (int j = 0; j < turbo->segments; j++) run_segment(turbo, decoder, j);

  /* stores after every segment ran, as the SISOs run in parallel */
  for (int k = 0; k < turbo->k; k++) {
    const step_t *step = &turbo->steps[k];
    turbo->le[decoder][step->position] = step->le;
    turbo->hard[step->position] = (uint8_t)step->hard;
  }
  memcpy(turbo->alpha_start[decoder], turbo->alpha_next,
         (size_t)turbo->segments * sizeof(vec_t));
  memcpy(turbo->beta_start[decoder], turbo->beta_next,
         (size_t)turbo->segments * (size_t)turbo->windows * sizeof(vec_t));
  turbo->ran[decoder] = 1;
  turbo->half++;
  return decoder + 1;
}

/* READ-BACK */

int abj_model_turbo_half_count(const abj_model_turbo_t *turbo) {
  return turbo != NULL ? turbo->half : 0;
}

int abj_model_turbo_m(const abj_model_turbo_t *turbo) {
  return turbo != NULL && turbo->ready ? turbo->m : 0;
}

int abj_model_turbo_windows(const abj_model_turbo_t *turbo) {
  return turbo != NULL && turbo->ready ? turbo->windows : 0;
}

static int decoder_ok(const abj_model_turbo_t *turbo, int decoder) {
  return turbo != NULL && turbo->ready && (decoder == 1 || decoder == 2);
}

int abj_model_turbo_tail_float(const abj_model_turbo_t *turbo, int decoder, int i,
                               double *sys, double *par) {
  if (!decoder_ok(turbo, decoder) || i < 0 || i >= ABJ_TURBO_TAIL) return ABJ_TURBO_EARG;
  if (sys != NULL) *sys = turbo->tail_sys[decoder - 1][i];
  if (par != NULL) *par = turbo->tail_par[decoder - 1][i];
  return ABJ_TURBO_OK;
}

int abj_model_turbo_tail(const abj_model_turbo_t *turbo, int decoder, int i, int *sys,
                         int *par) {
  double s;
  double p;
  int status = abj_model_turbo_tail_float(turbo, decoder, i, &s, &p);
  if (status != ABJ_TURBO_OK) return status;
  if (sys != NULL) *sys = (int)s;
  if (par != NULL) *par = (int)p;
  return ABJ_TURBO_OK;
}

int abj_model_turbo_get_le_float(const abj_model_turbo_t *turbo, int decoder, double *le) {
  if (!decoder_ok(turbo, decoder) || le == NULL) return ABJ_TURBO_EARG;
  memcpy(le, turbo->le[decoder - 1], (size_t)turbo->k * sizeof(double));
  return ABJ_TURBO_OK;
}

int abj_model_turbo_get_le(const abj_model_turbo_t *turbo, int decoder, int *le) {
  if (!decoder_ok(turbo, decoder) || le == NULL) return ABJ_TURBO_EARG;
  for (int i = 0; i < turbo->k; i++) le[i] = (int)turbo->le[decoder - 1][i];
  return ABJ_TURBO_OK;
}

int abj_model_turbo_get_hard(const abj_model_turbo_t *turbo, uint8_t *hard) {
  if (turbo == NULL || !turbo->ready || hard == NULL) return ABJ_TURBO_EARG;
  memcpy(hard, turbo->hard, (size_t)turbo->k);
  return ABJ_TURBO_OK;
}

static const step_t *step_at(const abj_model_turbo_t *turbo, int siso, int t) {
  if (turbo == NULL || !turbo->ready || siso < 0 || siso >= turbo->segments || t < 0 ||
      t >= turbo->m)
    return NULL;
  return &turbo->steps[siso * turbo->m + t];
}

int abj_model_turbo_get_step_float(const abj_model_turbo_t *turbo, int siso, int t,
                                   abj_model_turbo_step_float_t *step) {
  const step_t *from = step_at(turbo, siso, t);
  if (from == NULL || step == NULL) return ABJ_TURBO_EARG;
  step->position = from->position;
  step->row = from->row;
  step->lane = from->lane;
  step->ls = from->ls;
  step->lp = from->lp;
  step->la = from->la;
  step->e = from->e;
  step->le = from->le;
  step->lambda = from->lambda;
  step->hard = from->hard;
  return ABJ_TURBO_OK;
}

int abj_model_turbo_get_step(const abj_model_turbo_t *turbo, int siso, int t,
                             abj_model_turbo_step_t *step) {
  const step_t *from = step_at(turbo, siso, t);
  if (from == NULL || step == NULL) return ABJ_TURBO_EARG;
  step->position = from->position;
  step->row = from->row;
  step->lane = from->lane;
  step->ls = (int)from->ls;
  step->lp = (int)from->lp;
  step->la = (int)from->la;
  step->e = (int)from->e;
  step->le = (int)from->le;
  step->lambda = (int)from->lambda;
  step->hard = from->hard;
  return ABJ_TURBO_OK;
}

int abj_model_turbo_get_metrics(const abj_model_turbo_t *turbo, int siso, int t,
                                int64_t alpha[8], int64_t beta[8]) {
  if (step_at(turbo, siso, t) == NULL) return ABJ_TURBO_EARG;
  int k = siso * turbo->m + t;
  for (int s = 0; s < ABJ_TURBO_STATES; s++) {
    if (alpha != NULL) alpha[s] = (int64_t)turbo->alpha[k][s];
    if (beta != NULL) beta[s] = (int64_t)turbo->beta[k][s];
  }
  return ABJ_TURBO_OK;
}

int abj_model_turbo_alpha_start(const abj_model_turbo_t *turbo, int decoder, int segment,
                                int64_t metric[8]) {
  if (!decoder_ok(turbo, decoder) || segment < 1 || segment >= turbo->segments ||
      metric == NULL)
    return ABJ_TURBO_EARG;
  for (int s = 0; s < ABJ_TURBO_STATES; s++)
    metric[s] = (int64_t)turbo->alpha_start[decoder - 1][segment][s];
  return ABJ_TURBO_OK;
}

int abj_model_turbo_beta_start(const abj_model_turbo_t *turbo, int decoder, int segment,
                               int window, int64_t metric[8]) {
  if (!decoder_ok(turbo, decoder) || segment < 0 || segment >= turbo->segments || window < 0 ||
      window >= turbo->windows || metric == NULL)
    return ABJ_TURBO_EARG;
  for (int s = 0; s < ABJ_TURBO_STATES; s++)
    metric[s] = (int64_t)turbo->beta_start[decoder - 1][segment * turbo->windows + window][s];
  return ABJ_TURBO_OK;
}

int abj_model_turbo_spread(const abj_model_turbo_t *turbo, int64_t *metric_spread,
                           int64_t *beta_rel) {
  if (turbo == NULL || !turbo->ready) return ABJ_TURBO_EARG;
  if (metric_spread != NULL) *metric_spread = turbo->spread;
  if (beta_rel != NULL) *beta_rel = turbo->beta_rel;
  return ABJ_TURBO_OK;
}

/* WHOLE BLOCK */

static int args_ok(const abj_model_turbo_args_t *args) {
  return args != NULL && abj_model_turbo_qpp(args->k, NULL, NULL) == ABJ_TURBO_OK &&
         args->maxit >= 1 && args->maxit <= 31 && args->crc_sel >= 0 && args->crc_sel <= 2 &&
         args->ext_scale >= 0 && args->ext_scale <= 15;
}

static int run_block(abj_model_turbo_t *turbo, const abj_model_turbo_args_t *args, uint8_t *out,
                     uint8_t *hard, abj_model_turbo_result_t *result) {
  int k = args->k;
  uint8_t *bits = (uint8_t *)malloc((size_t)k);
  if (bits == NULL) return ABJ_TURBO_EMEM;
  int iterations = 0;
  int pass = 0;
  while (iterations < args->maxit) {
    abj_model_turbo_half_iteration(turbo);
    abj_model_turbo_half_iteration(turbo);
    iterations++;
    abj_model_turbo_get_hard(turbo, bits);
    pass = args->crc_sel != ABJ_TURBO_CRC_NONE && abj_model_turbo_crc(args->crc_sel, bits, k) == 0;
    if (args->stop_crc && pass) break;
  }
  if (out != NULL) {
    memset(out, 0, (size_t)(k / 8));
    for (int b = 0; b < k; b++) out[b / 8] |= (uint8_t)(bits[b] << (7 - b % 8));
  }
  if (hard != NULL) memcpy(hard, bits, (size_t)k);
  if (result != NULL) {
    result->iterations = iterations;
    result->crc_ok = pass;
  }
  free(bits);
  return ABJ_TURBO_OK;
}

int abj_model_turbo_decode(const abj_model_turbo_args_t *args, const int8_t *in, uint8_t *out,
                           uint8_t *hard, abj_model_turbo_result_t *result) {
  if (!args_ok(args) || in == NULL) return ABJ_TURBO_EARG;
  abj_model_turbo_cfg_t cfg = {args->k, args->f1, args->f2, args->ext_scale, 0, 0};
  abj_model_turbo_t *turbo = abj_model_turbo_new();
  if (turbo == NULL) return ABJ_TURBO_EMEM;
  int n = ABJ_TURBO_STREAM(args->k);
  int status = abj_model_turbo_init(turbo, &cfg, in, in + n, in + 2 * n);
  if (status == ABJ_TURBO_OK) status = run_block(turbo, args, out, hard, result);
  abj_model_turbo_free(turbo);
  return status;
}

int abj_model_turbo_decode_float(const abj_model_turbo_args_t *args, const double *in,
                                 uint8_t *out, uint8_t *hard, abj_model_turbo_result_t *result) {
  if (!args_ok(args) || in == NULL) return ABJ_TURBO_EARG;
  abj_model_turbo_cfg_t cfg = {args->k, args->f1, args->f2, args->ext_scale, 0, 0};
  abj_model_turbo_t *turbo = abj_model_turbo_new();
  if (turbo == NULL) return ABJ_TURBO_EMEM;
  int n = ABJ_TURBO_STREAM(args->k);
  int status = abj_model_turbo_init_float(turbo, &cfg, in, in + n, in + 2 * n);
  if (status == ABJ_TURBO_OK) status = run_block(turbo, args, out, hard, result);
  abj_model_turbo_free(turbo);
  return status;
}

/* JOB MODEL */

static uint32_t get32(const uint8_t *p) {
  return (uint32_t)p[0] | (uint32_t)p[1] << 8 | (uint32_t)p[2] << 16 | (uint32_t)p[3] << 24;
}

static uint64_t get64(const uint8_t *p) {
  return (uint64_t)get32(p) | (uint64_t)get32(p + 4) << 32;
}

static void put32(uint8_t *p, uint32_t v) {
  for (int i = 0; i < 4; i++) p[i] = (uint8_t)(v >> (8 * i));
}

int abj_model_turbo_desc(const uint8_t desc[64], abj_model_turbo_args_t *args,
                         uint64_t *in_addr, uint64_t *out_addr, uint32_t *tag) {
  if (desc == NULL || args == NULL) return ABJ_TURBO_EARG;
  uint32_t w0 = get32(desc);
  args->ext_scale = (int)((w0 >> 16) & 0xF);
  args->stop_crc = (int)((w0 >> 20) & 1);
  args->maxit = (int)((w0 >> 21) & 0x1F);
  args->crc_sel = (int)((w0 >> 26) & 3);
  args->k = (int)(get32(desc + 8) & 0x1FFF);
  args->f1 = (int)(get32(desc + 12) & 0x3FF);
  args->f2 = (int)((get32(desc + 12) >> 16) & 0x3FF);
  uint64_t in = get64(desc + 0x10);
  uint64_t out = get64(desc + 0x18);
  if (in_addr != NULL) *in_addr = in;
  if (out_addr != NULL) *out_addr = out;
  if (tag != NULL) *tag = get32(desc + 4);
  if ((w0 & 0xFF) != 2 || (in >> 48) != 0 || (out >> 48) != 0 || !args_ok(args))
    return ABJ_TURBO_EARG;
  return ABJ_TURBO_OK;
}

static int error_status(int resp) { return resp == 3 ? ABJ_TURBO_ST_DECERR : ABJ_TURBO_ST_SLVERR; }

int abj_model_turbo_job(const uint8_t desc[64], abj_model_turbo_read_fn read, abj_model_turbo_write_fn write,
                        void *user, abj_model_turbo_cpl_t *cpl) {
  if (desc == NULL || cpl == NULL) return ABJ_TURBO_EARG;
  abj_model_turbo_args_t args;
  uint64_t in_addr;
  uint64_t out_addr;
  memset(cpl, 0, sizeof(*cpl));
  cpl->opcode = desc[0];
  int checked = abj_model_turbo_desc(desc, &args, &in_addr, &out_addr, &cpl->tag);
  if (checked != ABJ_TURBO_OK) {
    cpl->status = ABJ_TURBO_ST_DESC_ERROR;
    return ABJ_TURBO_OK;
  }
  if (read == NULL || write == NULL) return ABJ_TURBO_EARG;

  uint32_t in_len = 3u * (uint32_t)ABJ_TURBO_STREAM(args.k);
  uint32_t out_len = (uint32_t)args.k / 8u;
  uint8_t *in = (uint8_t *)malloc(in_len);
  uint8_t *out = (uint8_t *)malloc(out_len);
  abj_model_turbo_result_t result = {0, 0};
  int status = in != NULL && out != NULL ? ABJ_TURBO_OK : ABJ_TURBO_EMEM;
  if (status == ABJ_TURBO_OK) {
    int resp = read(user, in_addr, in, in_len);
    if (resp != 0) {
      cpl->status = error_status(resp);
      status = ABJ_TURBO_EMEM;
    }
  }
  if (status == ABJ_TURBO_OK) status = abj_model_turbo_decode(&args, (const int8_t *)in, out,
                                                             NULL, &result);
  if (status == ABJ_TURBO_OK) {
    int resp = write(user, out_addr, out, out_len);
    if (resp != 0) {
      cpl->status = error_status(resp);
      status = ABJ_TURBO_EMEM;
    }
  }
  /* A job stopped by an error on its output write has decoded its block but reports CB_DONE 0,
     as every entry whose status is not OK (Completion entry) */
  if (status == ABJ_TURBO_OK) {
    cpl->status = ABJ_TURBO_ST_OK;
    cpl->crc_ok = result.crc_ok;
    cpl->cb_done = 1;
    cpl->iterations = result.iterations;
  }
  free(in);
  free(out);
  return status;
}

void abj_model_turbo_cpl_pack(const abj_model_turbo_cpl_t *cpl, int queue, int index,
                              uint8_t entry[32]) {
  memset(entry, 0, 32);
  put32(entry, cpl->tag);
  put32(entry + 4, (uint32_t)(cpl->status & 0xFF) | (uint32_t)(queue & 3) << 8 |
                       (uint32_t)(cpl->opcode & 0xFF) << 16 | (uint32_t)(cpl->crc_ok & 1) << 24 |
                       (uint32_t)(cpl->crc_ok & 1) << 25);
  put32(entry + 8, (uint32_t)(index & 0xFFFF) | (uint32_t)(cpl->cb_done & 0xFFFF) << 16);
  put32(entry + 12, (uint32_t)(cpl->iterations & 0xFFFF) |
                        (uint32_t)(cpl->iterations & 0xFF) << 16);
}
