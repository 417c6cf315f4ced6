#include "abj_model_ldpc.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

/* LIFTING SIZES */

static const int set_base[8] = {2, 3, 5, 7, 9, 11, 13, 15};

int abj_model_ldpc_set_index(int z) {
  for (int i = 0; i < 8; i++) {
    for (int size = set_base[i]; size <= ABJ_MODEL_MAX_Z; size *= 2) {
      if (size == z) return i;
    }
  }
  return -1;
}

static int gcd(int a, int b) {
  while (b != 0) {
    int t = a % b;
    a = b;
    b = t;
  }
  return a;
}

int abj_model_ldpc_chunks(int z, int *chunks, int *lanes, int *m) {
  if (abj_model_ldpc_set_index(z) < 0) return ABJ_MODEL_EARG;
  int c = (z + ABJ_MODEL_LANES - 1) / ABJ_MODEL_LANES;

  /* 320 and 352 are not divisible by three */
  if (z == 320 || z == 352) c = 4;
  int l = z / c;
  int step = l / gcd(l, 8) * 8;
  *chunks = c;
  *lanes = l;
  *m = ABJ_MODEL_LANES / step * step;
  return ABJ_MODEL_OK;
}

typedef struct {
  int rows;
  int cols;      /* including the two punctured columns */
  int sys_cols;
  int edges;
} bg_shape_t;

static int bg_shape(int bg, bg_shape_t *shape) {
  memset(shape, 0, sizeof(*shape));
  if (bg == 1) {
    shape->rows = 46;
    shape->cols = 68;
    shape->sys_cols = 22;
    shape->edges = 316;
  } else if (bg == 2) {
    shape->rows = 42;
    shape->cols = 52;
    shape->sys_cols = 10;
    shape->edges = 197;
  } else {
    return ABJ_MODEL_EARG;
  }
  return ABJ_MODEL_OK;
}

int abj_model_ldpc_k0(int bg, int z, int ncb, int rv) {
  static const int factor[2][4] = {{0, 17, 33, 56}, {0, 13, 25, 43}};
  bg_shape_t shape;
  if (bg_shape(bg, &shape) != ABJ_MODEL_OK || rv < 0 || rv > 3) return ABJ_MODEL_EARG;
  int n = (shape.cols - 2) * z;
  return (int)(((int64_t)factor[bg - 1][rv] * ncb) / n) * z;
}

/* CRC */

uint32_t abj_model_crc(int crc_type, const uint8_t *bits, int len) {
  uint32_t poly;
  int width;
  switch (crc_type) {
    case ABJ_MODEL_CRC_24A:
      poly = 0x864CFB;
      width = 24;
      break;
    case ABJ_MODEL_CRC_24B:
      poly = 0x800063;
      width = 24;
      break;
    case ABJ_MODEL_CRC_16:
      poly = 0x1021;
      width = 16;
      break;
    default:
      return 0;
  }
  uint32_t mask = (1u << width) - 1;
  uint32_t reg = 0;
  for (int i = 0; i < len; i++) {
    uint32_t feedback = ((reg >> (width - 1)) ^ bits[i]) & 1u;
    reg = (reg << 1) & mask;
    if (feedback) reg ^= poly & mask;
  }
  return reg;
}

/* SATURATION */

static int sat_int(int x, int limit) {
  if (x > limit) return limit;
  if (x < -limit) return -limit;
  return x;
}

static double sat_real(double x, double limit) {
  if (x > limit) return limit;
  if (x < -limit) return -limit;
  return x;
}

/* RATE RECOVERY */

typedef struct {
  int n;          /* circular buffer size N */
  int k;          /* systematic bits K */
  int ncb;
  int fill_lo;    /* filler positions fill_lo .. fill_hi-1 */
  int fill_hi;
  int cols;
} rr_geom_t;

static int rr_geometry(const abj_ldpc_rr_args_t *args, rr_geom_t *geom) {
  bg_shape_t shape;
  if (bg_shape(args->bg, &shape) != ABJ_MODEL_OK) return ABJ_MODEL_EARG;
  if (abj_model_ldpc_set_index(args->z) < 0) return ABJ_MODEL_EARG;
  int z = args->z;
  geom->n = (shape.cols - 2) * z;
  geom->k = shape.sys_cols * z;
  geom->cols = shape.cols;
  geom->ncb = args->ncb == 0 ? geom->n : args->ncb;
  geom->fill_lo = args->kprime - 2 * z;
  geom->fill_hi = geom->k - 2 * z;
  if (args->kprime < 2 * z + 1 || args->kprime > geom->k) return ABJ_MODEL_EARG;
  if (geom->ncb < geom->k - 2 * z || geom->ncb > geom->n) return ABJ_MODEL_EARG;
  if (args->rv < 0 || args->rv > 3 || args->e < 0) return ABJ_MODEL_EARG;
  switch (args->qm) {
    case 1:
    case 2:
    case 4:
    case 6:
    case 8:
      break;
    default:
      return ABJ_MODEL_EARG;
  }
  return ABJ_MODEL_OK;
}

int abj_model_ldpc_rate_recover(const abj_ldpc_rr_args_t *args, const int8_t *in,
                                const int8_t *harq_old, int8_t *soft) {
  rr_geom_t geom;
  int status = rr_geometry(args, &geom);
  if (status != ABJ_MODEL_OK) return status;

  int *acc = (int *)calloc((size_t)geom.n, sizeof(int));
  if (acc == NULL) return ABJ_MODEL_ENOMEM;

  /* Accumulation saturates at every addition, so the order of k matters */
  int per_row = args->e / args->qm;
  int count = per_row * args->qm;
  int pos = abj_model_ldpc_k0(args->bg, args->z, geom.ncb, args->rv);
  if (pos >= geom.fill_lo && pos < geom.fill_hi) pos = geom.fill_hi;
  if (pos >= geom.ncb) pos = 0;
  for (int k = 0; k < count; k++) {
    int i = k / per_row;
    int j = k % per_row;
    int x = sat_int(in[i + j * args->qm], ABJ_MODEL_FILLER_LLR);
    acc[pos] = sat_int(acc[pos] + x, ABJ_MODEL_FILLER_LLR);
    pos++;
    if (pos == geom.fill_lo) pos = geom.fill_hi;
    if (pos >= geom.ncb) pos = 0;
  }

  /* HARQ combining and filler */
  for (int p = 0; p < geom.n; p++) {
    int value = 0;
    if (p < geom.ncb) {
      value = acc[p];
      if (harq_old != NULL) value = sat_int(harq_old[p] + value, ABJ_MODEL_FILLER_LLR);
      if (p >= geom.fill_lo && p < geom.fill_hi) value = ABJ_MODEL_FILLER_LLR;
    }
    soft[p] = (int8_t)value;
  }
  free(acc);
  return ABJ_MODEL_OK;
}

int abj_model_ldpc_codeword_llr(const abj_ldpc_rr_args_t *args, const int8_t *soft,
                                int8_t *llr) {
  rr_geom_t geom;
  int status = rr_geometry(args, &geom);
  if (status != ABJ_MODEL_OK) return status;
  int z = args->z;
  for (int n = 0; n < geom.cols * z; n++) {
    int p = n - 2 * z;
    llr[n] = (p >= 0 && p < geom.ncb) ? soft[p] : 0;
  }
  return ABJ_MODEL_OK;
}

int abj_model_ldpc_landing_image(int bg, int z, const int8_t *llr, int8_t *rows) {
  bg_shape_t shape;
  int chunks, lanes, m;
  if (bg_shape(bg, &shape) != ABJ_MODEL_OK) return ABJ_MODEL_EARG;
  if (abj_model_ldpc_chunks(z, &chunks, &lanes, &m) != ABJ_MODEL_OK) return ABJ_MODEL_EARG;
  int count = (shape.cols - 2) * chunks;
  for (int col = 2; col < shape.cols; col++) {
    for (int chunk = 0; chunk < chunks; chunk++) {
      int8_t *row = rows + (size_t)((col - 2) * chunks + chunk) * ABJ_MODEL_LANES;
      for (int lane = 0; lane < ABJ_MODEL_LANES; lane++) {
        int element = (lane % lanes) * chunks + chunk;
        row[lane] = lane < m ? llr[col * z + element] : 0;
      }
    }
  }
  return count;
}

int abj_model_ldpc_harq_pack(const abj_ldpc_rr_args_t *args, const int8_t *soft,
                             uint8_t *bytes) {
  rr_geom_t geom;
  int status = rr_geometry(args, &geom);
  if (status != ABJ_MODEL_OK) return status;
  int count = (6 * geom.ncb + 7) / 8;
  memset(bytes, 0, (size_t)count);
  for (int p = 0; p < geom.ncb; p++) {
    int filler = p >= geom.fill_lo && p < geom.fill_hi;
    unsigned value = filler ? 0u : (unsigned)soft[p] & 0x3Fu;
    for (int t = 0; t < 6; t++) {
      int bit = 6 * p + t;
      bytes[bit / 8] |= (uint8_t)(((value >> t) & 1u) << (bit % 8));
    }
  }
  return count;
}

int abj_model_ldpc_harq_unpack(const abj_ldpc_rr_args_t *args, const uint8_t *bytes,
                               int8_t *soft) {
  rr_geom_t geom;
  int status = rr_geometry(args, &geom);
  if (status != ABJ_MODEL_OK) return status;
  for (int p = 0; p < geom.n; p++) {
    unsigned value = 0;
    if (p < geom.ncb) {
      for (int t = 0; t < 6; t++) {
        int bit = 6 * p + t;
        value |= (unsigned)((bytes[bit / 8] >> (bit % 8)) & 1u) << t;
      }
    }
    soft[p] = (int8_t)(value >= 32 ? (int)value - 64 : (int)value);
  }
  return ABJ_MODEL_OK;
}

/* GRAPH AND SCHEDULE */

typedef struct {
  int bg;
  int z;
  int rows;
  int cols;
  int decoded_rows;
  int num_edges;
  int edge_row[ABJ_MODEL_MAX_EDGES];
  int edge_col[ABJ_MODEL_MAX_EDGES];
  int edge_shift[ABJ_MODEL_MAX_EDGES];  /* V mod Z */
  int col_degree[ABJ_MODEL_MAX_COLS];   /* over the decoded rows */
  int sched_rows;
  int sched_start[ABJ_MODEL_MAX_ROWS + 1];
  int sched_edge[ABJ_MODEL_MAX_EDGES];
  int max_degree;
} graph_t;

static int graph_build(const abj_ldpc_cb_args_t *args, graph_t *g) {
  bg_shape_t shape;
  if (bg_shape(args->bg, &shape) != ABJ_MODEL_OK) return ABJ_MODEL_EARG;
  if (abj_model_ldpc_set_index(args->z) < 0) return ABJ_MODEL_EARG;
  if (args->num_edges < 0 || args->num_edges > ABJ_MODEL_MAX_EDGES) return ABJ_MODEL_EARG;
  if (args->layers < 0 || args->layers > shape.rows) return ABJ_MODEL_EARG;
  g->bg = args->bg;
  g->z = args->z;
  g->rows = shape.rows;
  g->cols = shape.cols;
  g->decoded_rows = args->layers == 0 ? shape.rows : args->layers;
  g->num_edges = args->num_edges;
  memset(g->col_degree, 0, sizeof(g->col_degree));

  /* Edge words */
  int decoded_edges = 0;
  for (int e = 0; e < args->num_edges; e++) {
    uint32_t word = args->edges[e];
    g->edge_row[e] = (int)((word >> 24) & 0x3Fu);
    g->edge_col[e] = (int)((word >> 16) & 0x7Fu);
    g->edge_shift[e] = (int)(word & 0x1FFu) % args->z;
    if (g->edge_row[e] >= shape.rows || g->edge_col[e] >= shape.cols) return ABJ_MODEL_ETABLE;
    if (g->edge_row[e] < g->decoded_rows) {
      g->col_degree[g->edge_col[e]]++;
      decoded_edges++;
    }
  }

  /* Row order: natural, or from the order table */
  g->sched_rows = 0;
  int filled = 0;
  if (args->order == NULL) {
    for (int row = 0; row < g->decoded_rows; row++) {
      g->sched_start[g->sched_rows] = filled;
      for (int col = 0; col < shape.cols; col++) {
        for (int e = 0; e < args->num_edges; e++) {
          if (g->edge_row[e] == row && g->edge_col[e] == col) g->sched_edge[filled++] = e;
        }
      }
      if (filled > g->sched_start[g->sched_rows]) g->sched_rows++;
    }
  } else {
    int seen_edge[ABJ_MODEL_MAX_EDGES] = {0};
    int seen_row[ABJ_MODEL_MAX_ROWS] = {0};
    if (args->order_len != decoded_edges) return ABJ_MODEL_EORDER;
    int current = -1;
    for (int i = 0; i < args->order_len; i++) {
      int e = args->order[i];
      if (e >= args->num_edges || seen_edge[e]) return ABJ_MODEL_EORDER;
      int row = g->edge_row[e];
      if (row >= g->decoded_rows) return ABJ_MODEL_EORDER;
      if (row != current) {
        /* A row met again after another one is not contiguous (Order table) */
        if (seen_row[row]) return ABJ_MODEL_EORDER;
        seen_row[row] = 1;
        current = row;
        g->sched_start[g->sched_rows++] = filled;
      }
      seen_edge[e] = 1;
      g->sched_edge[filled++] = e;
    }
  }
  g->sched_start[g->sched_rows] = filled;

  g->max_degree = 0;
  for (int r = 0; r < g->sched_rows; r++) {
    int degree = g->sched_start[r + 1] - g->sched_start[r];
    if (degree > g->max_degree) g->max_degree = degree;
  }
  return ABJ_MODEL_OK;
}

/* DECODE */

/* One implementation serves both modes, so the schedule cannot drift. In
   fixed mode every value is a small integer, which a double holds exactly. */
static int decode_run(const graph_t *g, const abj_ldpc_cb_args_t *args, const double *llr,
                      double offset, int fixed, uint8_t *hard, double *post,
                      abj_ldpc_cb_result_t *result) {
  int z = g->z;
  int bits = g->cols * z;
  if (args->maxit < 1 || args->kprime < 0 || args->kprime > bits) return ABJ_MODEL_EARG;
  double *p_val = (double *)malloc(sizeof(double) * (size_t)bits);
  double *r_val = (double *)calloc((size_t)(g->num_edges > 0 ? g->num_edges : 1) * (size_t)z,
                         sizeof(double));
  uint8_t *decision = (uint8_t *)malloc((size_t)bits);
  if (p_val == NULL || r_val == NULL || decision == NULL) {
    free(p_val);
    free(r_val);
    free(decision);
    return ABJ_MODEL_ENOMEM;
  }
  double q_val[ABJ_MODEL_MAX_EDGES];
  int bit_of[ABJ_MODEL_MAX_EDGES];
  int core_of[ABJ_MODEL_MAX_EDGES];
  double post_max = fixed ? 127.0 : INFINITY;
  double mag_max = fixed ? 31.0 : INFINITY;

  for (int n = 0; n < bits; n++) p_val[n] = llr[n];

  int iterations = 0;
  int weight = 0;
  int crc_ok = 0;
  for (;;) {
    int changed = 0;
    weight = 0;
    iterations++;

    for (int r = 0; r < g->sched_rows; r++) {
      int first = g->sched_start[r];
      int degree = g->sched_start[r + 1] - first;
      for (int eq = 0; eq < z; eq++) {
        double min1 = INFINITY;
        double min2 = INFINITY;
        int idx = -1;
        int sign_all = 0;
        int parity = 0;

        /* Read: Q, minima, sign product, read-time decisions */
        for (int k = 0; k < degree; k++) {
          int e = g->sched_edge[first + k];
          int element = eq + g->edge_shift[e];
          if (element >= z) element -= z;
          int n = g->edge_col[e] * z + element;
          double r_old = r_val[(size_t)e * z + eq];
          int core = g->col_degree[g->edge_col[e]] > 1;
          double q;
          if (core) {
            q = sat_real(p_val[n] - r_old, post_max);
            parity ^= p_val[n] < 0;
          } else {
            q = llr[n];
            parity ^= (llr[n] + r_old) < 0;
          }
          double mag = fabs(q) < mag_max ? fabs(q) : mag_max;
          if (mag < min1) {
            min2 = min1;
            min1 = mag;
            idx = k;
          } else if (mag < min2) {
            min2 = mag;
          }
          sign_all ^= q < 0;
          q_val[k] = q;
          bit_of[k] = n;
          core_of[k] = core;
        }
        weight += parity;

        /* Write: R and P */
        for (int k = 0; k < degree; k++) {
          int e = g->sched_edge[first + k];
          double mag = (k == idx ? min2 : min1) - offset;
          if (mag < 0) mag = 0;
          int negative = sign_all ^ (q_val[k] < 0);
          double r_new = negative ? -mag : mag;
          r_val[(size_t)e * z + eq] = r_new;
          if (core_of[k]) {
            int n = bit_of[k];
            double p_new = sat_real(q_val[k] + r_new, post_max);
            if ((p_new < 0) != (p_val[n] < 0)) changed = 1;
            p_val[n] = p_new;
          }
        }
      }
    }

    /* Hard decisions and stop rules */
    for (int n = 0; n < bits; n++) {
      int core = g->col_degree[n / z] > 1;
      decision[n] = core ? p_val[n] < 0 : llr[n] < 0;
    }
    crc_ok = args->crc_type != ABJ_MODEL_CRC_NONE &&
             abj_model_crc(args->crc_type, decision, args->kprime) == 0;
    if (args->stop_syn && weight == 0 && !changed) break;
    if (args->stop_crc && crc_ok) break;
    if (iterations >= args->maxit) break;
  }

  if (hard != NULL) memcpy(hard, decision, (size_t)bits);
  if (post != NULL) {
    for (int n = 0; n < bits; n++) post[n] = g->col_degree[n / z] > 1 ? p_val[n] : llr[n];
  }
  result->iterations = iterations;
  result->syndrome_weight = weight;
  result->crc_ok = crc_ok;
  free(p_val);
  free(r_val);
  free(decision);
  return ABJ_MODEL_OK;
}

int abj_model_ldpc_decode_cb(const abj_ldpc_cb_args_t *args, const int8_t *llr,
                             uint8_t *hard, int8_t *post, abj_ldpc_cb_result_t *result) {
  graph_t *g = (graph_t *)malloc(sizeof(graph_t));
  if (g == NULL) return ABJ_MODEL_ENOMEM;
  int status = graph_build(args, g);
  if (status == ABJ_MODEL_OK && (args->offset < 0 || args->offset > 3)) status = ABJ_MODEL_EARG;
  if (status != ABJ_MODEL_OK) {
    free(g);
    return status;
  }
  int bits = g->cols * g->z;
  double *in = (double *)calloc((size_t)bits, sizeof(double));
  double *out = post != NULL ? (double *)malloc(sizeof(double) * (size_t)bits) : NULL;
  if (in == NULL || (post != NULL && out == NULL)) {
    free(in);
    free(out);
    free(g);
    return ABJ_MODEL_ENOMEM;
  }

  /* The decoder takes 6-bit LLRs only */
  for (int n = 0; n < bits; n++) in[n] = sat_int(llr[n], ABJ_MODEL_FILLER_LLR);
  status = decode_run(g, args, in, args->offset, 1, hard, out, result);
  if (status == ABJ_MODEL_OK && post != NULL) {
    for (int n = 0; n < bits; n++) post[n] = (int8_t)out[n];
  }
  free(in);
  free(out);
  free(g);
  return status;
}

int abj_model_ldpc_decode_cb_float(const abj_ldpc_cb_args_t *args, const double *llr,
                                   double offset, uint8_t *hard,
                                   abj_ldpc_cb_result_t *result) {
  graph_t *g = (graph_t *)malloc(sizeof(graph_t));
  if (g == NULL) return ABJ_MODEL_ENOMEM;
  int status = graph_build(args, g);
  if (status == ABJ_MODEL_OK) status = decode_run(g, args, llr, offset, 0, hard, NULL, result);
  free(g);
  return status;
}

/* JOB MODEL */

static uint32_t get32(const uint8_t *p) {
  return (uint32_t)p[0] | (uint32_t)p[1] << 8 | (uint32_t)p[2] << 16 | (uint32_t)p[3] << 24;
}

static uint64_t get64(const uint8_t *p) { return (uint64_t)get32(p) | (uint64_t)get32(p + 4) << 32; }

static void put32(uint8_t *p, uint32_t value) {
  for (int i = 0; i < 4; i++) p[i] = (uint8_t)(value >> (8 * i));
}

static int lte_size_valid(int k) {
  if (k >= 40 && k <= 512) return k % 8 == 0;
  if (k > 512 && k <= 1024) return k % 16 == 0;
  if (k > 1024 && k <= 2048) return k % 32 == 0;
  if (k > 2048 && k <= 6144) return k % 64 == 0;
  return 0;
}

void abj_model_ldpc_init(abj_model_ldpc_t *model, abj_model_mem_read_fn read,
                         abj_model_mem_write_fn write, void *user) {
  memset(model, 0, sizeof(*model));
  model->read = read;
  model->write = write;
  model->user = user;
}

typedef struct {
  int bg;
  int rv;
  int qm;
  int harq;
  int offset;
  int stop_syn;
  int stop_crc;
  int maxit;
  int tb_crc16;
  int z;
  int kprime;
  int ncb;
  int num_cb;
  int layers;
  uint64_t in_addr;
  uint64_t out_addr;
  uint64_t harq_rd_addr;
  uint64_t harq_wr_addr;
  uint64_t cb_addr;
  uint64_t order_addr;
} ldpc_desc_t;

static void ldpc_desc_parse(const uint8_t *desc, ldpc_desc_t *d) {
  uint32_t ctrl = get32(desc);
  uint32_t word2 = get32(desc + 8);
  uint32_t word3 = get32(desc + 12);
  d->bg = (ctrl >> 8 & 1u) ? 2 : 1;
  d->rv = (int)(ctrl >> 9 & 3u);
  d->qm = (int)(ctrl >> 11 & 0xFu);
  d->harq = (int)(ctrl >> 15 & 3u);
  d->offset = (int)(ctrl >> 17 & 3u);
  d->stop_syn = (int)(ctrl >> 19 & 1u);
  d->stop_crc = (int)(ctrl >> 20 & 1u);
  d->maxit = (int)(ctrl >> 21 & 0x1Fu);
  d->tb_crc16 = (int)(ctrl >> 26 & 1u);
  d->z = (int)(word2 & 0x1FFu);
  d->kprime = (int)(word2 >> 16 & 0x3FFFu);
  d->ncb = (int)(word3 & 0xFFFFu);
  d->num_cb = (int)(word3 >> 16 & 0xFFu);
  d->layers = (int)(word3 >> 24);
  d->in_addr = get64(desc + 0x10);
  d->out_addr = get64(desc + 0x18);
  d->harq_rd_addr = get64(desc + 0x20);
  d->harq_wr_addr = get64(desc + 0x28);
  d->cb_addr = get64(desc + 0x30);
  d->order_addr = get64(desc + 0x38);
}

static int ldpc_desc_valid(const uint8_t *desc, const ldpc_desc_t *d) {
  bg_shape_t shape;
  bg_shape(d->bg, &shape);
  for (int a = 0; a < 6; a++) {
    if (get64(desc + 0x10 + 8 * a) >> 48) return 0;
  }
  if (abj_model_ldpc_set_index(d->z) < 0) return 0;
  if (!(d->qm == 1 || d->qm == 2 || d->qm == 4 || d->qm == 6 || d->qm == 8)) return 0;
  if (d->maxit == 0 || d->num_cb == 0 || d->harq == 3) return 0;
  int k = shape.sys_cols * d->z;
  int n = (shape.cols - 2) * d->z;
  if (d->kprime < 2 * d->z + 1 || d->kprime > k) return 0;
  if (d->ncb != 0 && (d->ncb < k - 2 * d->z || d->ncb > n)) return 0;
  if (d->layers != 0 && (d->layers < 4 || d->layers > shape.rows)) return 0;
  int l_cb = d->num_cb > 1 ? 24 : 0;

  /* With C > 1, K' must be above L_CB = 24 (Descriptor checks). Only Z of 11 or less reaches it. */
  if (d->kprime <= l_cb) return 0;
  if ((d->num_cb * (d->kprime - l_cb)) % 8 != 0) return 0;
  return 1;
}

static int mem_status(int resp) { return resp == 3 ? ABJ_MODEL_ST_DECERR : ABJ_MODEL_ST_SLVERR; }

static int mem_read(abj_model_ldpc_t *model, uint64_t addr, uint8_t *data, uint32_t len,
                    abj_model_ldpc_cpl_t *cpl) {
  if (len == 0) return 0;
  int resp = model->read(model->user, addr, data, len);
  if (resp == 2 || resp == 3) {
    cpl->status = mem_status(resp);
    return 1;
  }
  return 0;
}

static int mem_write(abj_model_ldpc_t *model, uint64_t addr, const uint8_t *data, uint32_t len,
                     abj_model_ldpc_cpl_t *cpl) {
  if (len == 0) return 0;
  int resp = model->write(model->user, addr, data, len);
  if (resp == 2 || resp == 3) {
    cpl->status = mem_status(resp);
    return 1;
  }
  return 0;
}

static int code_load_job(abj_model_ldpc_t *model, const uint8_t *desc,
                         abj_model_ldpc_cpl_t *cpl) {
  int bg = (get32(desc) >> 8 & 1u) ? 2 : 1;
  uint64_t addr = get64(desc + 0x10);
  uint8_t header[32];
  bg_shape_t shape;
  if (addr >> 48) {
    cpl->status = ABJ_MODEL_ST_DESC_ERROR;
    return ABJ_MODEL_OK;
  }
  if (mem_read(model, addr, header, sizeof(header), cpl)) return ABJ_MODEL_EMEM;
  bg_shape(bg, &shape);
  int match = get32(header) == 0x4350444Cu && get32(header + 4) == (uint32_t)bg &&
              get32(header + 8) == (uint32_t)shape.edges &&
              get32(header + 12) == ((uint32_t)shape.rows | (uint32_t)shape.cols << 16);
  for (int w = 4; w < 8; w++) match = match && get32(header + 4 * w) == 0;
  if (match) {
    model->table_addr[bg - 1] = addr;
    model->table_valid[bg - 1] = 1;
    cpl->status = ABJ_MODEL_ST_OK;
  } else {
    cpl->status = ABJ_MODEL_ST_TABLE_ERROR;
  }
  return ABJ_MODEL_OK;
}

static int turbo_job(const uint8_t *desc, abj_model_ldpc_cpl_t *cpl) {
  uint32_t ctrl = get32(desc);
  int k = (int)(get32(desc + 8) & 0x1FFFu);
  int maxit = (int)(ctrl >> 21 & 0x1Fu);
  int crc_sel = (int)(ctrl >> 26 & 3u);
  int valid = lte_size_valid(k) && maxit != 0 && crc_sel != 3 && !(get64(desc + 0x10) >> 48) &&
              !(get64(desc + 0x18) >> 48);
  cpl->status = ABJ_MODEL_ST_DESC_ERROR;

  /* A valid TURBO descriptor needs the turbo model for its result */
  return valid ? ABJ_MODEL_EARG : ABJ_MODEL_OK;
}

typedef struct {
  uint32_t edges[ABJ_MODEL_MAX_EDGES];
  uint16_t order[ABJ_MODEL_MAX_EDGES];
  int8_t soft[ABJ_MODEL_MAX_BITS];
  int8_t harq_old[ABJ_MODEL_MAX_BITS];
  int8_t llr[ABJ_MODEL_MAX_BITS];
  uint8_t hard[ABJ_MODEL_MAX_BITS];
  uint8_t harq_bytes[(6 * ABJ_MODEL_MAX_BITS + 7) / 8];
} ldpc_work_t;

static int ldpc_decode_job(abj_model_ldpc_t *model, const ldpc_desc_t *d,
                           abj_model_ldpc_cpl_t *cpl, ldpc_work_t *w) {
  bg_shape_t shape;
  bg_shape(d->bg, &shape);
  int z = d->z;
  int num_cb = d->num_cb;
  int l_cb = num_cb > 1 ? 24 : 0;
  int out_per_cb = d->kprime - l_cb;
  int64_t total_bits = (int64_t)num_cb * out_per_cb;
  int decoded_rows = d->layers == 0 ? shape.rows : d->layers;
  int i_ls = abj_model_ldpc_set_index(z);
  uint8_t word[8];

  /* Edge array of the set */
  uint64_t edge_addr = model->table_addr[d->bg - 1] + 32 + 4ull * (uint64_t)shape.edges * i_ls;
  uint8_t raw[4 * ABJ_MODEL_MAX_EDGES];

  /* A job stopped before its last HARQ write leaves the write buffer incomplete */
  cpl->harq_incomplete = d->harq != 0;
  if (mem_read(model, edge_addr, raw, 4u * (uint32_t)shape.edges, cpl)) return ABJ_MODEL_EMEM;
  int decoded_edges = 0;
  for (int e = 0; e < shape.edges; e++) {
    w->edges[e] = get32(raw + 4 * e);
    if ((int)(w->edges[e] >> 24 & 0x3Fu) < decoded_rows) decoded_edges++;
  }

  /* Order table */
  abj_ldpc_cb_args_t args;
  memset(&args, 0, sizeof(args));
  args.bg = d->bg;
  args.z = z;
  args.kprime = d->kprime;
  args.layers = d->layers;
  args.offset = d->offset;
  args.maxit = d->maxit;
  args.stop_syn = d->stop_syn;
  args.stop_crc = d->stop_crc;
  args.crc_type = num_cb > 1 ? ABJ_MODEL_CRC_24B
                             : (d->tb_crc16 ? ABJ_MODEL_CRC_16 : ABJ_MODEL_CRC_24A);
  args.edges = w->edges;
  args.num_edges = shape.edges;
  if (d->order_addr != 0) {
    if (mem_read(model, d->order_addr, raw, 2u * (uint32_t)decoded_edges, cpl)) return ABJ_MODEL_EMEM;
    for (int i = 0; i < decoded_edges; i++) {
      w->order[i] = (uint16_t)(raw[2 * i] | raw[2 * i + 1] << 8);
    }
    args.order = w->order;
    args.order_len = decoded_edges;
  }
  graph_t *g = (graph_t *)malloc(sizeof(graph_t));
  if (g == NULL) return ABJ_MODEL_ENOMEM;
  int status = graph_build(&args, g);
  free(g);
  if (status == ABJ_MODEL_EORDER) {
    /* Only the edge array and the order table were read, and nothing is written */
    cpl->status = ABJ_MODEL_ST_DESC_ERROR;
    cpl->harq_incomplete = 0;
    return ABJ_MODEL_OK;
  }
  if (status != ABJ_MODEL_OK) return status;

  /* Code-block table */
  uint32_t *e_of = (uint32_t *)calloc((size_t)num_cb, sizeof(uint32_t));
  uint8_t *out_bits = (uint8_t *)calloc((size_t)total_bits, 1);
  uint8_t *out_valid = (uint8_t *)calloc((size_t)total_bits, 1);
  if (e_of == NULL || out_bits == NULL || out_valid == NULL) {
    free(e_of);
    free(out_bits);
    free(out_valid);
    return ABJ_MODEL_ENOMEM;
  }
  int result = ABJ_MODEL_OK;
  for (int r = 0; r < num_cb && result == ABJ_MODEL_OK; r++) {
    if (mem_read(model, d->cb_addr + 16ull * r, word, 4, cpl)) result = ABJ_MODEL_EMEM;
    e_of[r] = get32(word);
  }

  /* Code blocks */
  abj_ldpc_rr_args_t rr = {d->bg, z, d->kprime, d->ncb, d->rv, d->qm, 0};
  int ncb = d->ncb == 0 ? (shape.cols - 2) * z : d->ncb;
  uint32_t harq_stride = (uint32_t)(((6 * ncb + 7) / 8 + 31) / 32 * 32);
  uint64_t llr_addr = d->in_addr;
  int all_done = 1;
  int all_crc = 1;
  for (int r = 0; r < num_cb && result == ABJ_MODEL_OK; r++) {
    uint32_t e = e_of[r];
    if (e == 0 && d->harq == 0) {
      all_done = 0;
      all_crc = 0;
      memset(word, 0, 4);
      if (mem_write(model, d->cb_addr + 16ull * r + 4, word, 4, cpl)) result = ABJ_MODEL_EMEM;
      continue;
    }

    /* Channel LLRs and rate recovery */
    int8_t *in = (int8_t *)malloc(e > 0 ? e : 1);
    if (in == NULL) {
      result = ABJ_MODEL_ENOMEM;
      break;
    }
    if (mem_read(model, llr_addr, (uint8_t *)in, e, cpl)) {
      free(in);
      result = ABJ_MODEL_EMEM;
      break;
    }
    llr_addr += e;
    rr.e = (int)e;
    const int8_t *old = NULL;
    if (d->harq == 2) {
      uint32_t bytes = (uint32_t)((6 * ncb + 7) / 8);
      if (mem_read(model, d->harq_rd_addr + (uint64_t)r * harq_stride, w->harq_bytes, bytes, cpl)) {
        free(in);
        result = ABJ_MODEL_EMEM;
        break;
      }
      abj_model_ldpc_harq_unpack(&rr, w->harq_bytes, w->harq_old);
      old = w->harq_old;
    }
    status = abj_model_ldpc_rate_recover(&rr, in, old, w->soft);
    free(in);
    if (status != ABJ_MODEL_OK) {
      result = status;
      break;
    }
    if (d->harq != 0) {
      int bytes = abj_model_ldpc_harq_pack(&rr, w->soft, w->harq_bytes);
      if (mem_write(model, d->harq_wr_addr + (uint64_t)r * harq_stride, w->harq_bytes,
                    (uint32_t)bytes, cpl)) {
        result = ABJ_MODEL_EMEM;
        break;
      }
    }
    abj_model_ldpc_codeword_llr(&rr, w->soft, w->llr);

    /* Decode and result word */
    abj_ldpc_cb_result_t cb;
    status = abj_model_ldpc_decode_cb(&args, w->llr, w->hard, NULL, &cb);
    if (status != ABJ_MODEL_OK) {
      result = status;
      break;
    }
    uint32_t value = (uint32_t)cb.iterations | (uint32_t)cb.crc_ok << 5 |
                     (uint32_t)(cb.syndrome_weight == 0) << 6 |
                     ((uint32_t)cb.syndrome_weight & 0x7FFFu) << 8 | 1u << 31;
    put32(word, value);
    if (mem_write(model, d->cb_addr + 16ull * r + 4, word, 4, cpl)) {
      result = ABJ_MODEL_EMEM;
      break;
    }
    cpl->cb_done++;
    cpl->iterations += cb.iterations;
    if (cb.iterations > cpl->max_iterations) cpl->max_iterations = cb.iterations;
    cpl->syndrome_weight += (uint32_t)cb.syndrome_weight;
    if (!cb.crc_ok) all_crc = 0;
    memcpy(out_bits + (size_t)r * out_per_cb, w->hard, (size_t)out_per_cb);
    memset(out_valid + (size_t)r * out_per_cb, 1, (size_t)out_per_cb);
  }

  if (result == ABJ_MODEL_OK) cpl->harq_incomplete = 0;

  /* Output bytes, skipping bytes with no bit of a decoded code block */
  if (result == ABJ_MODEL_OK) {
    int64_t bytes = total_bits / 8;
    uint8_t *packed = (uint8_t *)calloc((size_t)bytes, 1);
    uint8_t *keep = (uint8_t *)calloc((size_t)bytes, 1);
    if (packed == NULL || keep == NULL) result = ABJ_MODEL_ENOMEM;
    for (int64_t b = 0; b < total_bits && result == ABJ_MODEL_OK; b++) {
      packed[b / 8] |= (uint8_t)(out_bits[b] << (7 - b % 8));
      keep[b / 8] |= out_valid[b];
    }
    for (int64_t start = 0; start < bytes && result == ABJ_MODEL_OK;) {
      if (!keep[start]) {
        start++;
        continue;
      }
      int64_t end = start;
      while (end < bytes && keep[end]) end++;
      if (mem_write(model, d->out_addr + (uint64_t)start, packed + start, (uint32_t)(end - start),
                    cpl)) {
        result = ABJ_MODEL_EMEM;
      }
      start = end;
    }
    free(packed);
    free(keep);
  }

  if (result == ABJ_MODEL_OK) {
    int tb_type = d->tb_crc16 ? ABJ_MODEL_CRC_16 : ABJ_MODEL_CRC_24A;
    cpl->status = ABJ_MODEL_ST_OK;
    cpl->cb_crc_all = all_done && all_crc;
    cpl->tb_crc_ok = all_done && abj_model_crc(tb_type, out_bits, (int)total_bits) == 0;
  }
  free(e_of);
  free(out_bits);
  free(out_valid);
  return result;
}

int abj_model_ldpc_job(abj_model_ldpc_t *model, const uint8_t desc[64],
                       abj_model_ldpc_cpl_t *cpl) {
  memset(cpl, 0, sizeof(*cpl));
  cpl->opcode = desc[0];
  cpl->tag = get32(desc + 4);
  int result = ABJ_MODEL_OK;

  if (cpl->opcode == 3) {
    result = code_load_job(model, desc, cpl);
  } else if (cpl->opcode == 2) {
    result = turbo_job(desc, cpl);
  } else if (cpl->opcode != 1) {
    cpl->status = ABJ_MODEL_ST_DESC_ERROR;
  } else {
    ldpc_desc_t d;
    ldpc_desc_parse(desc, &d);
    if (!ldpc_desc_valid(desc, &d)) {
      cpl->status = ABJ_MODEL_ST_DESC_ERROR;
    } else if (!model->table_valid[d.bg - 1]) {
      cpl->status = ABJ_MODEL_ST_NO_CODE_TABLE;
    } else {
      ldpc_work_t *work = (ldpc_work_t *)malloc(sizeof(ldpc_work_t));
      if (work == NULL) return ABJ_MODEL_ENOMEM;
      result = ldpc_decode_job(model, &d, cpl, work);
      free(work);
    }
  }

  /* Only OK completions carry results, so a stopped job reports CB_DONE 0 however many code
     blocks it decoded (Completion entry) */
  if (cpl->status != ABJ_MODEL_ST_OK) {
    int harq_incomplete = cpl->harq_incomplete;
    int status = cpl->status;
    int opcode = cpl->opcode;
    uint32_t tag = cpl->tag;
    memset(cpl, 0, sizeof(*cpl));
    cpl->status = status;
    cpl->opcode = opcode;
    cpl->tag = tag;
    cpl->harq_incomplete = harq_incomplete;
  }
  return result;
}

void abj_model_ldpc_cpl_pack(const abj_model_ldpc_cpl_t *cpl, int queue, int index,
                             uint8_t entry[32]) {
  memset(entry, 0, 32);
  put32(entry, cpl->tag);
  put32(entry + 4, (uint32_t)(cpl->status & 0xFF) | (uint32_t)(queue & 3) << 8 |
                       (uint32_t)(cpl->opcode & 0xFF) << 16 | (uint32_t)cpl->tb_crc_ok << 24 |
                       (uint32_t)cpl->cb_crc_all << 25 | (uint32_t)cpl->harq_incomplete << 26);
  put32(entry + 8, (uint32_t)(index & 0xFFFF) | (uint32_t)(cpl->cb_done & 0xFFFF) << 16);
  put32(entry + 12, (uint32_t)(cpl->iterations & 0xFFFF) |
                        (uint32_t)(cpl->max_iterations & 0xFF) << 16);
  put32(entry + 16, cpl->syndrome_weight);
}

/* DPI WRAPPERS */

int abj_model_ldpc_decode_dpi(int bg, int z, int kprime, int layers, int offset, int maxit,
                              int stop_syn, int stop_crc, int crc_type,
                              const uint32_t *edges, int num_edges, const uint16_t *order,
                              int order_len, const char *llr, char *hard, char *post,
                              int *iterations, int *syndrome_weight, int *crc_ok) {
  abj_ldpc_cb_args_t args = {bg,       z,        kprime,    layers, offset,
                             maxit,    stop_syn, stop_crc,  crc_type, edges,
                             num_edges, order_len > 0 ? order : NULL, order_len};
  abj_ldpc_cb_result_t result = {0, 0, 0};
  int status = abj_model_ldpc_decode_cb(&args, (const int8_t *)llr, (uint8_t *)hard,
                                        (int8_t *)post, &result);
  *iterations = result.iterations;
  *syndrome_weight = result.syndrome_weight;
  *crc_ok = result.crc_ok;
  return status;
}

int abj_model_ldpc_rate_recover_dpi(int bg, int z, int kprime, int ncb, int rv, int qm, int e,
                                    const char *in_llr, char *llr) {
  abj_ldpc_rr_args_t args = {bg, z, kprime, ncb, rv, qm, e};
  if (e > ABJ_MODEL_DPI_MAX_E) return ABJ_MODEL_EARG;
  int8_t *soft = (int8_t *)malloc(ABJ_MODEL_MAX_BITS);
  if (soft == NULL) return ABJ_MODEL_ENOMEM;
  int status = abj_model_ldpc_rate_recover(&args, (const int8_t *)in_llr, NULL, soft);
  if (status == ABJ_MODEL_OK) status = abj_model_ldpc_codeword_llr(&args, soft, (int8_t *)llr);
  free(soft);
  return status;
}

int abj_model_ldpc_landing_dpi(int bg, int z, const char *llr, char *rows) {
  return abj_model_ldpc_landing_image(bg, z, (const int8_t *)llr, (int8_t *)rows);
}

int abj_model_ldpc_chunks_dpi(int z, int *chunks, int *lanes, int *m) {
  return abj_model_ldpc_chunks(z, chunks, lanes, m);
}

uint32_t abj_model_crc_dpi(int crc_type, const char *bits, int len) {
  if (len < 0 || len > ABJ_MODEL_DPI_MAX_CRC) return 0xFFFFFFFFu;
  return abj_model_crc(crc_type, (const uint8_t *)bits, len);
}
