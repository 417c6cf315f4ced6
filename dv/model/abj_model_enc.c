#include "abj_model_enc.h"

#include <stdlib.h>
#include <string.h>

/* BASE GRAPH SHAPES */

typedef struct {
  int rows;
  int cols;      /* including the two punctured columns */
  int kb;        /* systematic columns, K = kb * Z */
  int edges;
} enc_shape_t;

static int enc_shape(int bg, enc_shape_t *shape) {
  if (bg == 1) {
    shape->rows = 46;
    shape->cols = 68;
    shape->kb = 22;
    shape->edges = 316;
  } else if (bg == 2) {
    shape->rows = 42;
    shape->cols = 52;
    shape->kb = 10;
    shape->edges = 197;
  } else {
    return ABJ_MODEL_EARG;
  }
  return ABJ_MODEL_OK;
}

static uint32_t get32(const uint8_t *p) {
  return (uint32_t)p[0] | (uint32_t)p[1] << 8 | (uint32_t)p[2] << 16 | (uint32_t)p[3] << 24;
}

static uint64_t get64(const uint8_t *p) { return (uint64_t)get32(p) | (uint64_t)get32(p + 4) << 32; }

static int parity64(uint64_t x) {
  x ^= x >> 32;
  x ^= x >> 16;
  x ^= x >> 8;
  x ^= x >> 4;
  x ^= x >> 2;
  x ^= x >> 1;
  return (int)(x & 1u);
}

/* DESCRIPTOR */

void abj_model_enc_parse(const uint8_t desc[64], abj_enc_desc_t *d) {
  uint32_t ctrl = get32(desc);
  uint32_t word2 = get32(desc + 8);
  uint32_t word3 = get32(desc + 12);
  memset(d, 0, sizeof(*d));
  d->bg = (ctrl >> 8 & 1u) ? 2 : 1;
  d->rv = (int)(ctrl >> 9 & 3u);
  d->qm = (int)(ctrl >> 11 & 0xFu);
  d->tb_crc16 = (int)(ctrl >> 26 & 1u);
  d->z = (int)(word2 & 0x1FFu);
  d->kprime = (int)(word2 >> 16 & 0x3FFFu);
  d->ncb = (int)(word3 & 0xFFFFu);
  d->num_cb = (int)(word3 >> 16 & 0xFFu);
  d->in_addr = get64(desc + 0x10);
  d->out_addr = get64(desc + 0x18);
  d->e0 = get32(desc + 0x20) & 0xFFFFFFu;
  d->e1 = get32(desc + 0x24) & 0xFFFFFFu;
  d->e_switch = (int)(get32(desc + 0x28) & 0xFFu);
}

static int fields_ok(const abj_enc_desc_t *d) {
  enc_shape_t shape;
  if (enc_shape(d->bg, &shape) != ABJ_MODEL_OK) return 0;
  if (abj_model_ldpc_set_index(d->z) < 0) return 0;
  if (!(d->qm == 1 || d->qm == 2 || d->qm == 4 || d->qm == 6 || d->qm == 8)) return 0;
  if (d->num_cb < 1 || d->num_cb > ABJ_MODEL_ENC_MAX_CB) return 0;
  int k = shape.kb * d->z;
  int n = (shape.cols - 2) * d->z;
  if (d->kprime < 2 * d->z + 1 || d->kprime > k) return 0;
  if (d->ncb != 0 && (d->ncb < k - 2 * d->z || d->ncb > n)) return 0;
  int l_cb = d->num_cb > 1 ? 24 : 0;
  int l_tb = d->tb_crc16 ? 16 : 24;
  if (d->kprime <= l_cb) return 0;
  int64_t b = (int64_t)d->num_cb * (d->kprime - l_cb);
  if (b % 8 != 0 || b - l_tb < 8) return 0;
  if (d->e_switch < 0 || d->e_switch > d->num_cb) return 0;
  if (d->e_switch > 0 && d->e0 % (uint32_t)d->qm != 0) return 0;
  if (d->e_switch < d->num_cb && d->e1 % (uint32_t)d->qm != 0) return 0;
  return 1;
}

int abj_model_enc_check(const uint8_t desc[64]) {
  abj_enc_desc_t d;
  if (desc[0] != ABJ_MODEL_ENC_OPCODE) return ABJ_MODEL_ST_DESC_ERROR;
  if (get64(desc + 0x10) >> 48 || get64(desc + 0x18) >> 48) return ABJ_MODEL_ST_DESC_ERROR;
  abj_model_enc_parse(desc, &d);
  return fields_ok(&d) ? ABJ_MODEL_ST_OK : ABJ_MODEL_ST_DESC_ERROR;
}

int64_t abj_model_enc_payload_bytes(const abj_enc_desc_t *d) {
  int l_cb = d->num_cb > 1 ? 24 : 0;
  int l_tb = d->tb_crc16 ? 16 : 24;
  return ((int64_t)d->num_cb * (d->kprime - l_cb) - l_tb) / 8;
}

int64_t abj_model_enc_codeword_bits(const abj_enc_desc_t *d) {
  return (int64_t)d->e_switch * d->e0 + (int64_t)(d->num_cb - d->e_switch) * d->e1;
}

uint32_t abj_model_enc_e(const abj_enc_desc_t *d, int r) { return r < d->e_switch ? d->e0 : d->e1; }

/* CODE TABLE */

int abj_model_enc_table_header(int bg, const uint8_t header[32]) {
  enc_shape_t shape;
  if (enc_shape(bg, &shape) != ABJ_MODEL_OK) return ABJ_MODEL_ST_TABLE_ERROR;
  uint32_t w3 = get32(header + 12);
  int match = get32(header) == 0x4350444Cu && (get32(header + 4) & 0xFFu) == (uint32_t)bg &&
              (get32(header + 8) & 0xFFFFu) == (uint32_t)shape.edges &&
              (w3 & 0xFFu) == (uint32_t)shape.rows && (w3 >> 16 & 0xFFu) == (uint32_t)shape.cols;
  for (int w = 4; w < 8; w++) match = match && get32(header + 4 * w) == 0;
  return match ? ABJ_MODEL_ST_OK : ABJ_MODEL_ST_TABLE_ERROR;
}

int abj_model_enc_edge_array(int bg, int z, uint32_t *offset, uint32_t *len) {
  enc_shape_t shape;
  int i_ls = abj_model_ldpc_set_index(z);
  if (enc_shape(bg, &shape) != ABJ_MODEL_OK || i_ls < 0) return ABJ_MODEL_EARG;
  *len = 4u * (uint32_t)shape.edges;
  *offset = 32u + *len * (uint32_t)i_ls;
  return ABJ_MODEL_OK;
}

/* LDPC ENCODING
   Rows 0 to 3 tie the systematic columns to the four core parity columns. Their 4Z equations
   are solved with the inverse of the core block, found by elimination over GF(2), so that no
   shift value is assumed. Each later row then gives its extension column directly. */

struct abj_enc_code {
  int z;
  int kb;
  int rows;
  int cols;
  int num_edges;
  int row[ABJ_MODEL_MAX_EDGES];
  int col[ABJ_MODEL_MAX_EDGES];
  int shift[ABJ_MODEL_MAX_EDGES];           /* V mod Z */
  int row_first[ABJ_MODEL_MAX_ROWS + 1];
  int row_edge[ABJ_MODEL_MAX_EDGES];        /* edges grouped by row */
  int ext_edge[ABJ_MODEL_MAX_ROWS];
  int words;                                /* words of one row of the inverse */
  uint64_t *inverse;                        /* 4Z rows */
};

void abj_model_enc_code_free(abj_enc_code_t *code) {
  if (code == NULL) return;
  free(code->inverse);
  free(code);
}

static int core_invert(abj_enc_code_t *code) {
  int z = code->z;
  int n = 4 * z;
  int words = (n + 63) / 64;
  uint64_t *a = (uint64_t *)calloc((size_t)n * (size_t)words, sizeof(uint64_t));
  uint64_t *inv = (uint64_t *)calloc((size_t)n * (size_t)words, sizeof(uint64_t));
  if (a == NULL || inv == NULL) {
    free(a);
    free(inv);
    return ABJ_MODEL_ENOMEM;
  }

  /* Core block and identity */
  for (int e = 0; e < code->num_edges; e++) {
    int c = code->col[e] - code->kb;
    if (code->row[e] >= 4 || c < 0) continue;
    for (int j = 0; j < z; j++) {
      int t = c * z + (j + code->shift[e]) % z;
      a[(size_t)(code->row[e] * z + j) * words + t / 64] ^= 1ull << (t % 64);
    }
  }
  for (int t = 0; t < n; t++) inv[(size_t)t * words + t / 64] = 1ull << (t % 64);

  /* Gauss-Jordan */
  for (int col = 0; col < n; col++) {
    int w = col / 64;
    uint64_t bit = 1ull << (col % 64);
    int pivot = -1;
    for (int r = col; r < n && pivot < 0; r++) {
      if (a[(size_t)r * words + w] & bit) pivot = r;
    }
    if (pivot < 0) {
      free(a);
      free(inv);
      return ABJ_MODEL_ETABLE;
    }
    if (pivot != col) {
      for (int k = 0; k < words; k++) {
        uint64_t t = a[(size_t)pivot * words + k];
        a[(size_t)pivot * words + k] = a[(size_t)col * words + k];
        a[(size_t)col * words + k] = t;
        t = inv[(size_t)pivot * words + k];
        inv[(size_t)pivot * words + k] = inv[(size_t)col * words + k];
        inv[(size_t)col * words + k] = t;
      }
    }
    const uint64_t *a_piv = a + (size_t)col * words;
    const uint64_t *inv_piv = inv + (size_t)col * words;
    for (int r = 0; r < n; r++) {
      uint64_t *a_row = a + (size_t)r * words;
      if (r == col || !(a_row[w] & bit)) continue;
      uint64_t *inv_row = inv + (size_t)r * words;
      for (int k = w; k < words; k++) a_row[k] ^= a_piv[k];
      for (int k = 0; k < words; k++) inv_row[k] ^= inv_piv[k];
    }
  }
  free(a);
  code->words = words;
  code->inverse = inv;
  return ABJ_MODEL_OK;
}

static int code_build(abj_enc_code_t *code, const enc_shape_t *shape, const uint32_t *edges) {
  int count[ABJ_MODEL_MAX_ROWS] = {0};
  int ext_count[ABJ_MODEL_MAX_ROWS] = {0};
  int fill[ABJ_MODEL_MAX_ROWS];

  /* Edge words */
  for (int e = 0; e < shape->edges; e++) {
    int row = (int)(edges[e] >> 24 & 0x3Fu);
    int col = (int)(edges[e] >> 16 & 0x7Fu);
    if (row >= shape->rows || col >= shape->cols) return ABJ_MODEL_ETABLE;
    code->row[e] = row;
    code->col[e] = col;
    code->shift[e] = (int)(edges[e] & 0x1FFu) % code->z;
    count[row]++;

    /* Parity columns past the core belong to exactly one row each */
    if (col >= shape->kb + 4) {
      if (row < 4 || col != shape->kb + row) return ABJ_MODEL_ETABLE;
      ext_count[row]++;
      code->ext_edge[row] = e;
    }
  }
  for (int row = 4; row < shape->rows; row++) {
    if (ext_count[row] != 1) return ABJ_MODEL_ETABLE;
  }

  /* Edges by row */
  code->row_first[0] = 0;
  for (int row = 0; row < shape->rows; row++) code->row_first[row + 1] = code->row_first[row] + count[row];
  memcpy(fill, code->row_first, sizeof(int) * (size_t)shape->rows);
  for (int e = 0; e < shape->edges; e++) code->row_edge[fill[code->row[e]]++] = e;

  return core_invert(code);
}

abj_enc_code_t *abj_model_enc_code_new(int bg, int z, const uint32_t *edges, int *status) {
  enc_shape_t shape;
  *status = ABJ_MODEL_EARG;
  if (enc_shape(bg, &shape) != ABJ_MODEL_OK || abj_model_ldpc_set_index(z) < 0) return NULL;
  abj_enc_code_t *code = (abj_enc_code_t *)calloc(1, sizeof(abj_enc_code_t));
  if (code == NULL) {
    *status = ABJ_MODEL_ENOMEM;
    return NULL;
  }
  code->z = z;
  code->kb = shape.kb;
  code->rows = shape.rows;
  code->cols = shape.cols;
  code->num_edges = shape.edges;
  *status = code_build(code, &shape, edges);
  if (*status != ABJ_MODEL_OK) {
    abj_model_enc_code_free(code);
    return NULL;
  }
  return code;
}

int abj_model_enc_code_run(const abj_enc_code_t *code, const uint8_t *block, uint8_t *codeword) {
  int z = code->z;
  int kb = code->kb;
  uint64_t lambda[(4 * ABJ_MODEL_MAX_Z + 63) / 64] = {0};
  uint8_t acc[ABJ_MODEL_MAX_Z];
  memset(codeword, 0, (size_t)code->cols * (size_t)z);
  for (int n = 0; n < kb * z; n++) codeword[n] = block[n] & 1u;

  /* Core rows: systematic part, then the inverse */
  for (int e = 0; e < code->num_edges; e++) {
    if (code->row[e] >= 4 || code->col[e] >= kb) continue;
    const uint8_t *column = codeword + (size_t)code->col[e] * z;
    int s = code->shift[e];
    for (int j = 0; j < z; j++) {
      int t = code->row[e] * z + j;
      int element = j + s < z ? j + s : j + s - z;
      lambda[t / 64] ^= (uint64_t)column[element] << (t % 64);
    }
  }
  for (int t = 0; t < 4 * z; t++) {
    const uint64_t *row = code->inverse + (size_t)t * code->words;
    uint64_t sum = 0;
    for (int k = 0; k < code->words; k++) sum ^= row[k] & lambda[k];
    codeword[kb * z + t] = (uint8_t)parity64(sum);
  }

  /* Extension rows */
  for (int row = 4; row < code->rows; row++) {
    memset(acc, 0, (size_t)z);
    for (int i = code->row_first[row]; i < code->row_first[row + 1]; i++) {
      int e = code->row_edge[i];
      if (e == code->ext_edge[row]) continue;
      const uint8_t *column = codeword + (size_t)code->col[e] * z;
      int s = code->shift[e];
      for (int j = 0; j < z; j++) acc[j] ^= column[j + s < z ? j + s : j + s - z];
    }
    int e = code->ext_edge[row];
    uint8_t *column = codeword + (size_t)code->col[e] * z;
    int s = code->shift[e];
    for (int j = 0; j < z; j++) column[j + s < z ? j + s : j + s - z] = acc[j];
  }
  return ABJ_MODEL_OK;
}

int abj_model_enc_ldpc(int bg, int z, const uint32_t *edges, const uint8_t *block,
                       uint8_t *codeword) {
  int status;
  abj_enc_code_t *code = abj_model_enc_code_new(bg, z, edges, &status);
  if (code == NULL) return status;
  status = abj_model_enc_code_run(code, block, codeword);
  abj_model_enc_code_free(code);
  return status;
}

/* CRC ATTACHMENT AND SEGMENTATION */

static void attach_crc(int crc_type, int width, uint8_t *bits, int len) {
  uint32_t crc = abj_model_crc(crc_type, bits, len);
  for (int t = 0; t < width; t++) bits[len + t] = (uint8_t)(crc >> (width - 1 - t) & 1u);
}

int abj_model_enc_segment(const abj_enc_desc_t *d, const uint8_t *payload, uint8_t *blocks) {
  enc_shape_t shape;
  if (!fields_ok(d) || enc_shape(d->bg, &shape) != ABJ_MODEL_OK) return ABJ_MODEL_EARG;
  int k = shape.kb * d->z;
  int l_cb = d->num_cb > 1 ? 24 : 0;
  int l_tb = d->tb_crc16 ? 16 : 24;
  int per_cb = d->kprime - l_cb;
  int b_bits = d->num_cb * per_cb;
  int a_bits = b_bits - l_tb;
  uint8_t *b = (uint8_t *)malloc((size_t)b_bits);
  if (b == NULL) return ABJ_MODEL_ENOMEM;

  /* Payload bits and transport-block CRC */
  for (int n = 0; n < a_bits; n++) b[n] = (uint8_t)(payload[n / 8] >> (7 - n % 8) & 1u);
  attach_crc(d->tb_crc16 ? ABJ_MODEL_CRC_16 : ABJ_MODEL_CRC_24A, l_tb, b, a_bits);

  /* Code blocks, code-block CRC and filler */
  for (int r = 0; r < d->num_cb; r++) {
    uint8_t *block = blocks + (size_t)r * k;
    memset(block, 0, (size_t)k);
    memcpy(block, b + (size_t)r * per_cb, (size_t)per_cb);
    if (l_cb) attach_crc(ABJ_MODEL_CRC_24B, l_cb, block, per_cb);
  }
  free(b);
  return ABJ_MODEL_OK;
}

/* BIT SELECTION AND INTERLEAVING */

typedef struct {
  int ncb;
  int fill_lo;   /* filler positions fill_lo .. fill_hi-1 of d */
  int fill_hi;
  int k0;
} select_geom_t;

static int select_geometry(int bg, int z, int kprime, int ncb, int rv, select_geom_t *g) {
  enc_shape_t shape;
  if (enc_shape(bg, &shape) != ABJ_MODEL_OK || abj_model_ldpc_set_index(z) < 0) return ABJ_MODEL_EARG;
  int k = shape.kb * z;
  int n = (shape.cols - 2) * z;
  g->ncb = ncb == 0 ? n : ncb;
  g->fill_lo = kprime - 2 * z;
  g->fill_hi = k - 2 * z;
  if (kprime < 2 * z + 1 || kprime > k || g->ncb < k - 2 * z || g->ncb > n) return ABJ_MODEL_EARG;
  if (rv < 0 || rv > 3) return ABJ_MODEL_EARG;
  g->k0 = abj_model_ldpc_k0(bg, z, g->ncb, rv);
  return ABJ_MODEL_OK;
}

/* f_(i + j*Qm) = e_(i*E/Qm + j), placed at bit base + i + j*Qm of out, packed MSB first or one
   bit per byte */
static void select_bits(const select_geom_t *g, int qm, uint32_t e, const uint8_t *d, uint8_t *out,
                        uint64_t base, int packed) {
  if (e == 0) return;
  uint32_t per_row = e / (uint32_t)qm;
  uint32_t i = 0;
  uint32_t j = 0;
  int pos = g->k0;
  if (pos >= g->fill_lo && pos < g->fill_hi) pos = g->fill_hi;
  if (pos >= g->ncb) pos = 0;
  for (uint32_t k = 0; k < e; k++) {
    uint64_t n = base + i + (uint64_t)j * (uint64_t)qm;
    if (packed) {
      if (d[pos] & 1u) out[n / 8] |= (uint8_t)(0x80u >> (n % 8));
    } else {
      out[n] = d[pos] & 1u;
    }
    if (++j == per_row) {
      j = 0;
      i++;
    }
    pos++;
    if (pos == g->fill_lo) pos = g->fill_hi;
    if (pos >= g->ncb) pos = 0;
  }
}

int abj_model_enc_rate_match(int bg, int z, int kprime, int ncb, int rv, int qm, uint32_t e,
                             const uint8_t *d, uint8_t *f) {
  select_geom_t g;
  int status = select_geometry(bg, z, kprime, ncb, rv, &g);
  if (status != ABJ_MODEL_OK) return status;
  if (!(qm == 1 || qm == 2 || qm == 4 || qm == 6 || qm == 8) || e % (uint32_t)qm != 0) return ABJ_MODEL_EARG;
  select_bits(&g, qm, e, d, f, 0, 0);
  return ABJ_MODEL_OK;
}

/* JOB */

int abj_model_enc_run(const abj_enc_desc_t *d, const uint32_t *edges, const uint8_t *payload,
                      uint8_t *out) {
  enc_shape_t shape;
  select_geom_t g;
  int status;
  if (!fields_ok(d) || enc_shape(d->bg, &shape) != ABJ_MODEL_OK) return ABJ_MODEL_EARG;
  status = select_geometry(d->bg, d->z, d->kprime, d->ncb, d->rv, &g);
  if (status != ABJ_MODEL_OK) return status;
  abj_enc_code_t *code = abj_model_enc_code_new(d->bg, d->z, edges, &status);
  if (code == NULL) return status;
  int k = shape.kb * d->z;
  uint8_t *blocks = (uint8_t *)malloc((size_t)d->num_cb * (size_t)k);
  uint8_t *codeword = (uint8_t *)malloc((size_t)shape.cols * (size_t)d->z);
  if (blocks == NULL || codeword == NULL) {
    status = ABJ_MODEL_ENOMEM;
  } else {
    status = abj_model_enc_segment(d, payload, blocks);
  }

  if (status == ABJ_MODEL_OK) {
    uint64_t base = 0;
    memset(out, 0, (size_t)((abj_model_enc_codeword_bits(d) + 7) / 8));
    for (int r = 0; r < d->num_cb; r++) {
      uint32_t e = abj_model_enc_e(d, r);
      if (e == 0) continue;
      abj_model_enc_code_run(code, blocks + (size_t)r * k, codeword);
      select_bits(&g, d->qm, e, codeword + 2 * d->z, out, base, 1);
      base += e;
    }
  }
  free(blocks);
  free(codeword);
  abj_model_enc_code_free(code);
  return status;
}

static int mem_status(int resp) { return resp == 3 ? ABJ_MODEL_ST_DECERR : ABJ_MODEL_ST_SLVERR; }

int abj_model_enc_job(abj_model_ldpc_t *model, const uint8_t desc[64], abj_model_ldpc_cpl_t *cpl) {
  abj_enc_desc_t d;
  uint32_t offset, len;
  uint8_t raw[4 * ABJ_MODEL_MAX_EDGES];
  uint32_t edges[ABJ_MODEL_MAX_EDGES];
  int resp;
  memset(cpl, 0, sizeof(*cpl));
  cpl->opcode = desc[0];
  cpl->tag = get32(desc + 4);
  if (abj_model_enc_check(desc) != ABJ_MODEL_ST_OK) {
    cpl->status = ABJ_MODEL_ST_DESC_ERROR;
    return ABJ_MODEL_OK;
  }
  abj_model_enc_parse(desc, &d);
  if (!model->table_valid[d.bg - 1]) {
    cpl->status = ABJ_MODEL_ST_NO_CODE_TABLE;
    return ABJ_MODEL_OK;
  }

  /* Edge array and payload */
  abj_model_enc_edge_array(d.bg, d.z, &offset, &len);
  resp = model->read(model->user, model->table_addr[d.bg - 1] + offset, raw, len);
  if (resp == 2 || resp == 3) {
    cpl->status = mem_status(resp);
    return ABJ_MODEL_EMEM;
  }
  for (uint32_t e = 0; e < len / 4; e++) edges[e] = get32(raw + 4 * e);
  uint32_t payload_bytes = (uint32_t)abj_model_enc_payload_bytes(&d);
  uint32_t out_bytes = (uint32_t)((abj_model_enc_codeword_bits(&d) + 7) / 8);
  uint8_t *payload = (uint8_t *)malloc(payload_bytes);
  uint8_t *out = (uint8_t *)malloc(out_bytes > 0 ? out_bytes : 1);
  if (payload == NULL || out == NULL) {
    free(payload);
    free(out);
    return ABJ_MODEL_ENOMEM;
  }
  resp = model->read(model->user, d.in_addr, payload, payload_bytes);
  int result = ABJ_MODEL_OK;
  if (resp == 2 || resp == 3) {
    cpl->status = mem_status(resp);
    result = ABJ_MODEL_EMEM;
  }

  /* Codeword */
  if (result == ABJ_MODEL_OK) result = abj_model_enc_run(&d, edges, payload, out);
  if (result == ABJ_MODEL_OK && out_bytes > 0) {
    resp = model->write(model->user, d.out_addr, out, out_bytes);
    if (resp == 2 || resp == 3) {
      cpl->status = mem_status(resp);
      result = ABJ_MODEL_EMEM;
    }
  }
  if (result == ABJ_MODEL_OK) {
    cpl->status = ABJ_MODEL_ST_OK;
    cpl->cb_done = d.num_cb;
  }
  free(payload);
  free(out);
  return result;
}

/* DPI WRAPPERS */

int abj_model_enc_job_dpi(const char *desc, const char *payload, const char *table, int table_len,
                          char *out) {
  abj_enc_desc_t d;
  uint8_t raw[64];
  uint32_t offset, len;
  uint32_t edges[ABJ_MODEL_MAX_EDGES];
  memcpy(raw, desc, sizeof(raw));
  if (abj_model_enc_check(raw) != ABJ_MODEL_ST_OK) return ABJ_MODEL_ST_DESC_ERROR;
  abj_model_enc_parse(raw, &d);
  if (table == NULL || table_len < 32 ||
      abj_model_enc_table_header(d.bg, (const uint8_t *)table) != ABJ_MODEL_ST_OK) {
    return ABJ_MODEL_ST_TABLE_ERROR;
  }
  abj_model_enc_edge_array(d.bg, d.z, &offset, &len);
  int64_t out_bytes = (abj_model_enc_codeword_bits(&d) + 7) / 8;
  if ((int64_t)offset + len > table_len || abj_model_enc_payload_bytes(&d) > ABJ_MODEL_ENC_DPI_PAYLOAD ||
      out_bytes > ABJ_MODEL_ENC_DPI_OUT) {
    return ABJ_MODEL_EARG;
  }
  for (uint32_t e = 0; e < len / 4; e++) edges[e] = get32((const uint8_t *)table + offset + 4 * e);
  uint8_t *buffer = (uint8_t *)malloc(out_bytes > 0 ? (size_t)out_bytes : 1);
  if (buffer == NULL) return ABJ_MODEL_ENOMEM;
  int status = abj_model_enc_run(&d, edges, (const uint8_t *)payload, buffer);
  if (status == ABJ_MODEL_OK) memcpy(out, buffer, (size_t)out_bytes);
  free(buffer);
  return status;
}

int abj_model_enc_sizes_dpi(const char *desc, int *payload_bytes, int *out_bytes) {
  abj_enc_desc_t d;
  uint8_t raw[64];
  memcpy(raw, desc, sizeof(raw));
  *payload_bytes = 0;
  *out_bytes = 0;
  int status = abj_model_enc_check(raw);
  if (status != ABJ_MODEL_ST_OK) return status;
  abj_model_enc_parse(raw, &d);
  *payload_bytes = (int)abj_model_enc_payload_bytes(&d);
  *out_bytes = (int)((abj_model_enc_codeword_bits(&d) + 7) / 8);
  return status;
}
