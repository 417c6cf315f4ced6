#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "abj_model_enc.h"
#include "abj_model_fe.h"
#include "abj_model_ldpc.h"
#include "abj_model_turbo.h"
#include "abj_regs.h"

/* SPARSE MEMORY */
#define PAGE_BITS    12
#define PAGE_BYTES   (1u << PAGE_BITS)
#define HASH_BUCKETS 4096u

struct page {
  uint64_t number;
  struct page *next;
  uint8_t data[PAGE_BYTES];
};

static struct page *buckets[HASH_BUCKETS];

static struct page *page_get(uint64_t addr) {
  uint64_t number = addr >> PAGE_BITS;
  unsigned bucket = (unsigned)((number * 0x9E3779B97F4A7C15ull) >> 52) % HASH_BUCKETS;
  struct page *p;
  for (p = buckets[bucket]; p; p = p->next) {
    if (p->number == number) return p;
  }
  p = (struct page *)malloc(sizeof(struct page));
  p->number = number;
  p->next = buckets[bucket];
  buckets[bucket] = p;
  /* Unwritten bytes hold an address hash so that stale reads show up. */
  for (unsigned i = 0; i < PAGE_BYTES; i++) {
    uint64_t a = (number << PAGE_BITS) + i;
    p->data[i] = (uint8_t)((a * 0x2545F4914F6CDD1Dull) >> 56);
  }
  return p;
}

void abj_mem_write8(int64_t addr, int data) {
  page_get((uint64_t)addr)->data[(uint64_t)addr & (PAGE_BYTES - 1)] = (uint8_t)data;
}

int abj_mem_read8(int64_t addr) {
  return page_get((uint64_t)addr)->data[(uint64_t)addr & (PAGE_BYTES - 1)];
}

void abj_mem_write32(int64_t addr, int data) {
  for (int i = 0; i < 4; i++) abj_mem_write8(addr + i, (int)(((uint32_t)data >> (8 * i)) & 0xFF));
}

int abj_mem_read32(int64_t addr) {
  uint32_t v = 0;
  for (int i = 0; i < 4; i++) v |= (uint32_t)abj_mem_read8(addr + i) << (8 * i);
  return (int)v;
}

void abj_mem_fill(int64_t addr, int len, int data) {
  for (int i = 0; i < len; i++) abj_mem_write8(addr + i, data);
}

int abj_mem_load(const char *path, int64_t addr) {
  FILE *file = fopen(path, "rb");
  int count = 0;
  int c;
  if (file == NULL) return -1;
  while ((c = fgetc(file)) != EOF) abj_mem_write8(addr + count++, c);
  fclose(file);
  return count;
}

/* ADDRESS REGIONS */
#define MAX_REGIONS 64

struct region {
  int used;
  int port;  /* -1 for every port */
  uint64_t lo;
  uint64_t hi;
  int kind;
  int value;
};

static struct region regions[MAX_REGIONS];

int abj_mem_add_region(int port, int64_t lo, int64_t hi, int kind, int value) {
  for (int i = 0; i < MAX_REGIONS; i++) {
    if (!regions[i].used) {
      regions[i].used = 1;
      regions[i].port = port;
      regions[i].lo = (uint64_t)lo;
      regions[i].hi = (uint64_t)hi;
      regions[i].kind = kind;
      regions[i].value = value;
      return i;
    }
  }
  fprintf(stderr, "abj_mem: region table full\n");
  return -1;
}

void abj_mem_remove_region(int id) {
  if (id >= 0 && id < MAX_REGIONS) regions[id].used = 0;
}

void abj_mem_clear_regions(void) {
  memset(regions, 0, sizeof(regions));
}

/* A beat matches a region when any of its 32 bytes lies inside it. */
int abj_mem_region_value(int port, int64_t beat_addr, int kind) {
  uint64_t lo = (uint64_t)beat_addr & ~31ull;
  uint64_t hi = lo + 32;
  for (int i = 0; i < MAX_REGIONS; i++) {
    const struct region *r = &regions[i];
    if (r->used && r->kind == kind && (r->port < 0 || r->port == port) && lo < r->hi && r->lo < hi)
      return r->value;
  }
  return 0;
}

/* RANDOM STREAMS */
#define RAND_STREAMS 64
static uint64_t rand_state[RAND_STREAMS];

unsigned abj_rand(int stream) {
  uint64_t *s = &rand_state[(unsigned)stream % RAND_STREAMS];
  uint64_t x = *s;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  *s = x;
  return (unsigned)((x * 0x2545F4914F6CDD1Dull) >> 32);
}

static int model_errors;
static int model_verbose;

void abj_model_set_verbose(int on) { model_verbose = on; }

void abj_mem_init(int seed) {
  for (unsigned b = 0; b < HASH_BUCKETS; b++) {
    while (buckets[b]) {
      struct page *p = buckets[b];
      buckets[b] = p->next;
      free(p);
    }
  }
  abj_mem_clear_regions();
  for (int i = 0; i < RAND_STREAMS; i++)
    rand_state[i] = 0x9E3779B97F4A7C15ull * (uint64_t)(i + 1) ^ ((uint64_t)(uint32_t)seed << 17) ^ 0x5DEECE66Dull;
  for (int i = 0; i < RAND_STREAMS; i++)
    for (int k = 0; k < 8; k++) (void)abj_rand(i);
  model_errors = 0;
}

/* REFERENCE MODEL STATE */
#define FIFO_DEPTH     8192u
#define READY_AFTER    5     /* cycles from the last descriptor beat to ready, at the earliest */
#define READY_LATEST   15    /* the same, at the latest */
#define SIDE_SLOTS     3
#define ALL_SLOTS      4
#define LONG_AGO       INT64_MIN

struct desc_rec {
  uint16_t index;
  uint8_t raw[ABJ_DESC_BYTES];
  int enabled_seen;   /* ring was enabled after the doorbell */
  int allow_abort;
  int strict_abort;
  int in_abort;       /* counts toward ABORTING */
  int override_status;
  int halves;
  int fetch_resp;
  int fetched;
  int64_t fetch_cycle;
  int started;
  int64_t start_number;
};

struct ring {
  uint32_t base_lo;
  uint32_t base_hi;
  uint32_t size;
  uint32_t head;
  uint32_t tail;
  uint32_t enable;
  uint32_t priority;
  uint32_t aborting;
  uint32_t abort_left;
  uint32_t fetch_stopped;
  int64_t entry_aw[2];      /* AW cycles of the last two entries */
  struct desc_rec fifo[FIFO_DEPTH];
  unsigned first;
  unsigned count;
};

struct instance {
  uint32_t ctrl;
  uint32_t err;
  uint32_t irq_enable;
  uint32_t job_timeout;
  uint32_t drain_timeout;
  uint32_t irq_threshold;
  uint32_t irq_timer;
  uint32_t cpl_base_lo;
  uint32_t cpl_base_hi;
  uint32_t cpl_size;
  uint32_t cpl_prod;
  uint32_t cpl_cons;
  uint32_t cpl_enable;
  uint32_t cpl_stopped;
  uint32_t cpl_discard;     /* entries after a failed one that may still arrive, one bit each */
  uint32_t bg_loaded[2];
  uint64_t table_addr[2];
  int fatal;
  int loader_active;        /* a valid LDPC descriptor posted since LOADER_WAIT was last cleared */
  int ldpc_decoded;         /* LDPC jobs completed OK with a decoded block */
  int turbo_decoded;        /* TURBO jobs completed OK */
  int enc_encoded;          /* LDPC_ENC jobs completed OK */
  struct ring rings[ABJ_QUEUES];
  int order_check;
  int rr_last[4];
  int ambiguous;
  int order_checked;
  int64_t starts;
  int slots_held[2];        /* decode side, encode side */
  int64_t slot_free_from[2];
  int slots_known;          /* cleared by a failed entry write until no slot is held */
  int64_t last_pick;        /* earliest arbitration cycle of the previous start */
  int64_t code_load_aw;     /* AW cycle of the last CODE_LOAD entry */
  int passed;               /* entries written ahead of an older start of another ring */
  int completed;
  int status_count[16];
};

static struct instance model[ABJ_MODEL_INSTANCES];

static struct instance *inst_get(int inst) {
  return &model[(unsigned)inst % ABJ_MODEL_INSTANCES];
}

static void fail(int inst, const char *what) {
  model_errors++;
  printf("abj_model[%d]: mismatch: %s\n", inst, what);
}

static uint32_t log2_clamp(uint32_t v) {
  v &= ABJ_SIZE_MASK;
  if (v == 0) return 1;
  if (v > ABJ_SIZE_MAX_LOG2) return ABJ_SIZE_MAX_LOG2;
  return v;
}

static uint64_t ring_base(const struct ring *r) {
  return ((uint64_t)(r->base_hi & ABJ_BASE_HI_MASK) << 32) | (r->base_lo & ABJ_Q_BASE_LO_MASK);
}

static uint64_t cpl_base(const struct instance *m) {
  return ((uint64_t)(m->cpl_base_hi & ABJ_BASE_HI_MASK) << 32) | (m->cpl_base_lo & ABJ_CPL_BASE_LO_MASK);
}

static struct desc_rec *fifo_at(struct ring *r, unsigned i) {
  return &r->fifo[(r->first + i) % FIFO_DEPTH];
}

void abj_model_reset(int inst) {
  struct instance *m = inst_get(inst);
  memset(m, 0, sizeof(*m));
  m->irq_threshold = 1;
  m->cpl_size = 1;
  for (int q = 0; q < (int)ABJ_QUEUES; q++) {
    m->rings[q].size = 1;
    m->rings[q].entry_aw[0] = LONG_AGO;
    m->rings[q].entry_aw[1] = LONG_AGO;
  }
  for (int p = 0; p < 4; p++) m->rr_last[p] = -1;
  m->slot_free_from[0] = LONG_AGO;
  m->slot_free_from[1] = LONG_AGO;
  m->slots_known = 1;
  m->last_pick = LONG_AGO;
  m->code_load_aw = LONG_AGO;
}

int abj_model_errors(void) { return model_errors; }
int abj_model_ldpc_decoded(int inst) { return inst_get(inst)->ldpc_decoded; }
int abj_model_turbo_decoded(int inst) { return inst_get(inst)->turbo_decoded; }
int abj_model_enc_encoded(int inst) { return inst_get(inst)->enc_encoded; }
int abj_model_prod(int inst) { return (int)(inst_get(inst)->cpl_prod & 0xFFFF); }
int abj_model_completed(int inst) { return inst_get(inst)->completed; }
int abj_model_ambiguous(int inst) { return inst_get(inst)->ambiguous; }
int abj_model_order_checked(int inst) { return inst_get(inst)->order_checked; }
int abj_model_passed(int inst) { return inst_get(inst)->passed; }

int abj_model_status_count(int inst, int status) {
  return inst_get(inst)->status_count[(unsigned)status % 16];
}

int abj_model_pending_queue(int inst, int queue) {
  return (int)inst_get(inst)->rings[(unsigned)queue % ABJ_QUEUES].count;
}

int abj_model_pending(int inst) {
  int n = 0;
  for (int q = 0; q < (int)ABJ_QUEUES; q++) n += abj_model_pending_queue(inst, q);
  return n;
}

void abj_model_set_order_check(int inst, int on) {
  struct instance *m = inst_get(inst);
  m->order_check = on;
  for (int p = 0; p < 4; p++) m->rr_last[p] = -1;
}

void abj_model_expect_status(int inst, int queue, int index, int status) {
  struct ring *r = &inst_get(inst)->rings[(unsigned)queue % ABJ_QUEUES];
  for (unsigned i = 0; i < r->count; i++) {
    struct desc_rec *d = fifo_at(r, i);
    if (d->index == (uint16_t)index) {
      d->override_status = status;
      return;
    }
  }
  fail(inst, "status override for a descriptor that is not pending");
}

/* DESCRIPTOR CHECKS */
static uint32_t raw32(const uint8_t *raw, unsigned byte) {
  return (uint32_t)raw[byte] | (uint32_t)raw[byte + 1] << 8 | (uint32_t)raw[byte + 2] << 16 |
         (uint32_t)raw[byte + 3] << 24;
}

static int addr_ok(const uint8_t *raw, unsigned byte) {
  return (raw32(raw, byte + 4) >> 16) == 0;
}

static int lifting_size_ok(uint32_t z) {
  static const uint32_t a[8] = {2, 3, 5, 7, 9, 11, 13, 15};
  for (int i = 0; i < 8; i++)
    for (uint32_t v = a[i]; v <= 384; v *= 2)
      if (v == z) return 1;
  return 0;
}

static int lte_size_ok(uint32_t k) {
  if (k >= 40 && k <= 512) return k % 8 == 0;
  if (k > 512 && k <= 1024) return k % 16 == 0;
  if (k > 1024 && k <= 2048) return k % 32 == 0;
  if (k > 2048 && k <= 6144) return k % 64 == 0;
  return 0;
}

static int ldpc_fields_ok(const uint8_t *raw) {
  uint32_t w0 = raw32(raw, 0);
  uint32_t w2 = raw32(raw, 8);
  uint32_t w3 = raw32(raw, 12);
  int bg2 = (w0 & ABJ_D_BG2) != 0;
  uint32_t qm = (w0 & ABJ_D_QM_MASK) >> ABJ_D_QM_SHIFT;
  uint32_t harq = (w0 & ABJ_D_HARQ_MASK) >> ABJ_D_HARQ_SHIFT;
  uint32_t maxit = (w0 & ABJ_D_MAXIT_MASK) >> ABJ_D_MAXIT_SHIFT;
  uint32_t z = w2 & 0x1FF;
  uint32_t kprime = (w2 >> 16) & 0x3FFF;
  uint32_t ncb = w3 & 0xFFFF;
  uint32_t num_cb = (w3 >> 16) & 0xFF;
  uint32_t layers = w3 >> 24;
  uint32_t k = (bg2 ? 10 : 22) * z;
  uint32_t n = (bg2 ? 50 : 66) * z;
  uint32_t rows = bg2 ? ABJ_BG2_ROWS : ABJ_BG1_ROWS;
  uint32_t l_cb = num_cb > 1 ? 24 : 0;

  for (unsigned byte = 0x10; byte < 0x40; byte += 8)
    if (!addr_ok(raw, byte)) return 0;
  if (!lifting_size_ok(z)) return 0;
  if (qm != 1 && qm != 2 && qm != 4 && qm != 6 && qm != 8) return 0;
  if (maxit == 0 || num_cb == 0 || harq == 3) return 0;
  if (kprime < 2 * z + 1 || kprime > k) return 0;
  if (ncb != 0 && (ncb < k - 2 * z || ncb > n)) return 0;
  if (layers != 0 && (layers < 4 || layers > rows)) return 0;
  /* With C > 1, K' must be above L_CB */
  if (kprime <= l_cb || ((num_cb * (kprime - l_cb)) & 7) != 0) return 0;
  return 1;
}

/* LDPC_ENC: Z, QM, NUM_CB, K' and NCB as for LDPC, a payload A = C(K' - L_CB) - L_TB of whole
   bytes and at least 8 bits, E_SWITCH within NUM_CB, and each E in use a multiple of QM */
static int enc_fields_ok(const uint8_t *raw) {
  uint32_t w0 = raw32(raw, 0);
  uint32_t w2 = raw32(raw, 8);
  uint32_t w3 = raw32(raw, 12);
  int bg2 = (w0 & ABJ_D_BG2) != 0;
  uint32_t qm = (w0 & ABJ_D_QM_MASK) >> ABJ_D_QM_SHIFT;
  uint32_t z = w2 & 0x1FF;
  uint32_t kprime = (w2 >> 16) & 0x3FFF;
  uint32_t ncb = w3 & 0xFFFF;
  uint32_t num_cb = (w3 >> 16) & 0xFF;
  uint32_t e0 = raw32(raw, 0x20) & 0xFFFFFF;
  uint32_t e1 = raw32(raw, 0x24) & 0xFFFFFF;
  uint32_t e_switch = raw32(raw, 0x28) & 0xFF;
  uint32_t k = (bg2 ? 10 : 22) * z;
  uint32_t n = (bg2 ? 50 : 66) * z;
  uint32_t l_cb = num_cb > 1 ? 24 : 0;
  uint32_t l_tb = (w0 & ABJ_D_TB_CRC16) ? 16 : 24;
  uint32_t b;

  if (!addr_ok(raw, 0x10) || !addr_ok(raw, 0x18)) return 0;
  if (!lifting_size_ok(z)) return 0;
  if (qm != 1 && qm != 2 && qm != 4 && qm != 6 && qm != 8) return 0;
  if (num_cb == 0) return 0;
  if (kprime < 2 * z + 1 || kprime > k) return 0;
  if (ncb != 0 && (ncb < k - 2 * z || ncb > n)) return 0;
  if (kprime <= l_cb) return 0;
  b = num_cb * (kprime - l_cb);
  if ((b & 7) != 0 || b < l_tb + 8) return 0;
  if (e_switch > num_cb) return 0;
  if (e_switch > 0 && e0 % qm != 0) return 0;
  if (e_switch < num_cb && e1 % qm != 0) return 0;
  return 1;
}

static int turbo_fields_ok(const uint8_t *raw) {
  uint32_t w0 = raw32(raw, 0);
  uint32_t maxit = (w0 & ABJ_D_MAXIT_MASK) >> ABJ_D_MAXIT_SHIFT;
  uint32_t crc_sel = (w0 & ABJ_D_CRC_SEL_MASK) >> ABJ_D_CRC_SEL_SHIFT;
  if (!addr_ok(raw, 0x10) || !addr_ok(raw, 0x18)) return 0;
  return lte_size_ok(raw32(raw, 8) & 0x1FFF) && maxit != 0 && crc_sel != 3;
}

/* The header is read as whole beats, so the first erroring beat decides. */
static int table_header_status(int inst, const uint8_t *raw) {
  uint64_t addr = (uint64_t)raw32(raw, 0x10) | (uint64_t)raw32(raw, 0x14) << 32;
  int bg2 = (raw32(raw, 0) & ABJ_D_BG2) != 0;
  uint32_t w[8];
  for (uint64_t beat = addr & ~31ull; beat < addr + 32; beat += 32) {
    int resp = abj_mem_region_value(inst, (int64_t)beat, ABJ_REGION_READ_RESP);
    if (resp == 2) return ABJ_ST_SLVERR;
    if (resp == 3) return ABJ_ST_DECERR;
  }
  for (int i = 0; i < 8; i++) w[i] = (uint32_t)abj_mem_read32((int64_t)(addr + 4 * i));
  if (w[0] != ABJ_CODE_TABLE_MAGIC) return ABJ_ST_TABLE_ERROR;
  if ((w[1] & 0xFF) != (bg2 ? 2u : 1u)) return ABJ_ST_TABLE_ERROR;
  if ((w[2] & 0xFFFF) != (bg2 ? ABJ_BG2_EDGES : ABJ_BG1_EDGES)) return ABJ_ST_TABLE_ERROR;
  if ((w[3] & 0xFF) != (bg2 ? ABJ_BG2_ROWS : ABJ_BG1_ROWS)) return ABJ_ST_TABLE_ERROR;
  if (((w[3] >> 16) & 0xFF) != (bg2 ? ABJ_BG2_COLS : ABJ_BG1_COLS)) return ABJ_ST_TABLE_ERROR;
  return ABJ_ST_OK;
}

/* DECODE JOBS
   The job models run when the completion arrives. They read the inputs from the shared memory,
   where the engine has already written the outputs, so each write of a model is compared with
   memory instead of being made. */
struct job_check {
  int inst;
  int mismatches;
  int64_t first_bad;
};

static int region_resp(int inst, uint64_t addr, uint32_t len, int kind) {
  for (uint64_t beat = addr & ~31ull; beat < addr + len; beat += 32) {
    int resp = abj_mem_region_value(inst, (int64_t)beat, kind);
    if (resp == 2 || resp == 3) return resp;
  }
  return 0;
}

static int job_read(void *user, uint64_t addr, uint8_t *data, uint32_t len) {
  struct job_check *c = (struct job_check *)user;
  int resp = region_resp(c->inst, addr, len, ABJ_REGION_READ_RESP);
  if (resp) return resp;
  for (uint32_t i = 0; i < len; i++) data[i] = (uint8_t)abj_mem_read8((int64_t)(addr + i));
  return 0;
}

static int job_write(void *user, uint64_t addr, const uint8_t *data, uint32_t len) {
  struct job_check *c = (struct job_check *)user;
  int resp = region_resp(c->inst, addr, len, ABJ_REGION_WRITE_RESP);
  if (resp) return resp;
  for (uint32_t i = 0; i < len; i++) {
    if ((uint8_t)abj_mem_read8((int64_t)(addr + i)) != data[i]) {
      if (c->mismatches++ == 0) c->first_bad = (int64_t)(addr + i);
    }
  }
  return 0;
}

/* Lane updates of one iteration over the decoded rows, from the registered edge array */
static int64_t ldpc_lane_updates(const struct instance *m, const uint8_t *raw) {
  uint32_t w0 = raw32(raw, 0);
  int bg2 = (w0 & ABJ_D_BG2) != 0;
  uint32_t z = raw32(raw, 8) & 0x1FF;
  uint32_t layers = raw32(raw, 12) >> 24;
  uint32_t edges = bg2 ? ABJ_BG2_EDGES : ABJ_BG1_EDGES;
  uint32_t rows = layers ? layers : (bg2 ? ABJ_BG2_ROWS : ABJ_BG1_ROWS);
  uint64_t base = m->table_addr[bg2] + 32 + 4ull * edges * (uint64_t)abj_model_ldpc_set_index((int)z);
  int64_t count = 0;
  for (uint32_t e = 0; e < edges; e++)
    if (((uint32_t)abj_mem_read32((int64_t)(base + 4 * e)) >> 24 & 0x3F) < rows) count++;
  return count * z;
}

/* Status of an LDPC job. For a decoded job, words 1 to 4 of the entry are filled in. */
static int predict_ldpc(int inst, const uint8_t *raw, uint32_t e[5], int *decoded) {
  struct instance *m = inst_get(inst);
  int bg2 = (raw32(raw, 0) & ABJ_D_BG2) != 0;
  struct job_check check = {inst, 0, 0};
  abj_model_ldpc_t ldpc;
  abj_model_ldpc_cpl_t cpl;
  uint8_t entry[32];
  char text[200];
  int result;
  *decoded = 0;
  if (!ldpc_fields_ok(raw)) return ABJ_ST_DESC_ERROR;
  if (!m->bg_loaded[bg2]) return ABJ_ST_NO_CODE_TABLE;
  abj_model_ldpc_init(&ldpc, job_read, job_write, &check);
  ldpc.table_addr[0] = m->table_addr[0];
  ldpc.table_addr[1] = m->table_addr[1];
  ldpc.table_valid[0] = m->bg_loaded[0] != 0;
  ldpc.table_valid[1] = m->bg_loaded[1] != 0;
  result = abj_model_ldpc_job(&ldpc, raw, &cpl);
  if (result != ABJ_MODEL_OK && result != ABJ_MODEL_EMEM) {
    snprintf(text, sizeof(text), "LDPC model refused tag 0x%08x (%d)", raw32(raw, 4), result);
    fail(inst, text);
  }
  if (cpl.status == ABJ_ST_OK && check.mismatches) {
    snprintf(text, sizeof(text), "LDPC tag 0x%08x: %d written bytes differ from the model, first at 0x%llx",
             raw32(raw, 4), check.mismatches, (unsigned long long)check.first_bad);
    fail(inst, text);
  }
  abj_model_ldpc_cpl_pack(&cpl, 0, 0, entry);
  e[1] |= raw32(entry, 4) & 0xFFFF0000u;
  e[2] |= raw32(entry, 8) & 0xFFFF0000u;
  e[3] = raw32(entry, 12);
  e[4] = raw32(entry, 16);
  *decoded = cpl.cb_done;
  return cpl.status;
}

/* Status of a TURBO job. For a decoded job, words 1 to 4 of the entry are filled in. */
static int predict_turbo(int inst, const uint8_t *raw, uint32_t e[5], int *decoded) {
  struct job_check check = {inst, 0, 0};
  abj_model_turbo_cpl_t cpl;
  uint8_t entry[32];
  char text[240];
  int result = abj_model_turbo_job(raw, job_read, job_write, &check, &cpl);
  *decoded = 0;
  if (result != ABJ_TURBO_OK && result != ABJ_TURBO_EMEM) {
    snprintf(text, sizeof(text), "turbo model refused tag 0x%08x (%d)", raw32(raw, 4), result);
    fail(inst, text);
  }
  if (result == ABJ_TURBO_EMEM && cpl.status == ABJ_TURBO_ST_OK) fail(inst, "turbo model out of memory");
  if (cpl.status == ABJ_TURBO_ST_OK && check.mismatches) {
    snprintf(text, sizeof(text),
             "TURBO tag 0x%08x (word 0 0x%08x, K %u, IN_ADDR 0x%llx): %d written bytes differ from the model, "
             "first at 0x%llx",
             raw32(raw, 4), raw32(raw, 0), raw32(raw, 8) & 0x1FFF,
             (unsigned long long)raw32(raw, 0x10) | (unsigned long long)raw32(raw, 0x14) << 32, check.mismatches,
             (unsigned long long)check.first_bad);
    fail(inst, text);
  }
  abj_model_turbo_cpl_pack(&cpl, 0, 0, entry);
  e[1] |= raw32(entry, 4) & 0xFFFF0000u;
  e[2] |= raw32(entry, 8) & 0xFFFF0000u;
  e[3] = raw32(entry, 12);
  e[4] = raw32(entry, 16);
  *decoded = cpl.cb_done;
  return cpl.status;
}

/* One run of the encoder model with the given registration of the job's base graph */
static int enc_run(int inst, const uint8_t *raw, int valid, uint64_t table_addr, abj_model_ldpc_cpl_t *cpl,
                   struct job_check *check) {
  int bg2 = (raw32(raw, 0) & ABJ_D_BG2) != 0;
  abj_model_ldpc_t enc;
  abj_model_ldpc_init(&enc, job_read, job_write, check);
  enc.table_addr[bg2] = table_addr;
  enc.table_valid[bg2] = valid;
  check->inst = inst;
  check->mismatches = 0;
  check->first_bad = 0;
  return abj_model_enc_job(&enc, raw, cpl);
}

/* Status of an LDPC_ENC job, from its own descriptor checks, the registered table and the
   encoder model. For an encoded job, CB_DONE is filled in. The job may have taken its table from
   a CODE_LOAD whose entry is still to be written, because entries of different rings are not
   ordered, so a pending CODE_LOAD with a good header is tried when the registration seen here
   does not give the reported outcome. */
static int predict_enc(int inst, const uint8_t *raw, int reported, uint32_t e[5], int *encoded) {
  struct instance *m = inst_get(inst);
  int bg2 = (raw32(raw, 0) & ABJ_D_BG2) != 0;
  struct job_check check;
  abj_model_ldpc_cpl_t cpl;
  uint8_t entry[32];
  char text[200];
  int result = enc_run(inst, raw, m->bg_loaded[bg2] != 0, m->table_addr[bg2], &cpl, &check);
  int matched = cpl.status == reported && !(reported == ABJ_ST_OK && check.mismatches);
  for (int q = 0; q < (int)ABJ_QUEUES && !matched; q++) {
    for (unsigned i = 0; i < m->rings[q].count && !matched; i++) {
      const uint8_t *load = fifo_at(&m->rings[q], i)->raw;
      struct job_check other;
      abj_model_ldpc_cpl_t other_cpl;
      if ((raw32(load, 0) & 0xFF) != ABJ_OP_CODE_LOAD || ((raw32(load, 0) & ABJ_D_BG2) != 0) != bg2 ||
          !addr_ok(load, 0x10) || table_header_status(inst, load) != ABJ_ST_OK)
        continue;
      int other_result = enc_run(inst, raw, 1, (uint64_t)raw32(load, 0x10) | (uint64_t)raw32(load, 0x14) << 32,
                                 &other_cpl, &other);
      if (other_cpl.status == reported && !(reported == ABJ_ST_OK && other.mismatches)) {
        matched = 1;
        result = other_result;
        cpl = other_cpl;
        check = other;
      }
    }
  }
  if (result != ABJ_MODEL_OK && result != ABJ_MODEL_EMEM) {
    snprintf(text, sizeof(text), "LDPC_ENC model refused tag 0x%08x (%d)", raw32(raw, 4), result);
    fail(inst, text);
  }
  if (cpl.status == ABJ_ST_OK && check.mismatches) {
    snprintf(text, sizeof(text), "LDPC_ENC tag 0x%08x: %d codeword bytes differ from the model, first at 0x%llx",
             raw32(raw, 4), check.mismatches, (unsigned long long)check.first_bad);
    fail(inst, text);
  }
  abj_model_ldpc_cpl_pack(&cpl, 0, 0, entry);
  e[1] |= raw32(entry, 4) & 0xFFFF0000u;
  e[2] |= raw32(entry, 8) & 0xFFFF0000u;
  e[3] = raw32(entry, 12);
  e[4] = raw32(entry, 16);
  *encoded = cpl.cb_done;
  return cpl.status;
}

/* Words 5 to 7 of an LDPC_ENC job that the encoder took. DECODE_CYCLES runs from the encoder
   taking the job to its commit and is bounded by the job's life only. The stall counts are 0. */
static void check_enc_counts(int inst, const struct desc_rec *d, const uint32_t w[8], int64_t aw_cycle) {
  char text[200];
  if (w[6] || w[7] || (d->fetched && (int64_t)w[5] > aw_cycle - d->fetch_cycle)) {
    snprintf(text, sizeof(text), "ring index %u tag 0x%08x: DECODE_CYCLES %u (at most %lld), stalls %u %u (none)",
             d->index, w[0], w[5], (long long)(d->fetched ? aw_cycle - d->fetch_cycle : -1), w[6], w[7]);
    fail(inst, text);
  }
}

/* Words 5 to 7 of a decoded TURBO job: word 6 is the longest half-iteration, at most K/8 + 80
   cycles, word 7 counts bank-conflict stalls, of which there are none, and word 5 sums the
   2 x ITERATIONS half-iterations. A half-iteration cannot be shorter than M = K/8 cycles when a
   SISO takes one trellis step per cycle. */
static void check_turbo_counts(int inst, const struct desc_rec *d, const uint32_t w[8], int64_t aw_cycle) {
  char text[280];
  int64_t decode = w[5], half_max = w[6], bank = w[7];
  int64_t m = (int64_t)(raw32(d->raw, 8) & 0x1FFF) / 8;
  /* A CRC stop may run one more decoder-1 half-iteration while the CRC is checked. */
  int64_t halves = 2 * (int64_t)(w[3] & 0xFFFF);
  if (half_max > m + 80 || half_max < m || bank != 0 || decode < half_max + (halves - 1) * m ||
      decode > (halves + 1) * half_max || (d->fetched && decode > aw_cycle - d->fetch_cycle)) {
    snprintf(text, sizeof(text),
             "ring index %u tag 0x%08x: DECODE_CYCLES %lld for %lld half-iterations, HALF_ITERATION_MAX %lld "
             "(K/8 = %lld to K/8 + 80), bank-conflict stalls %lld (none allowed)",
             d->index, w[0], (long long)decode, (long long)halves, (long long)half_max, (long long)m,
             (long long)bank);
    fail(inst, text);
  }
}

/* Words 5 to 7 against limits: nothing counted without a decoded block, no more stall than
   decode cycles, no fewer decode cycles than the lane updates need, and no more than the job's life */
static void check_counts(int inst, const struct desc_rec *d, const uint32_t w[8], int decoded,
                         int64_t aw_cycle) {
  struct instance *m = inst_get(inst);
  char text[240];
  uint32_t decode = w[5], hazard = w[6], bank = w[7];
  int64_t updates;
  int64_t floor_cycles;
  if (!decoded) {
    if (decode || hazard || bank) {
      snprintf(text, sizeof(text), "ring index %u tag 0x%08x: counts %u %u %u with no decoded code block",
               d->index, w[0], decode, hazard, bank);
      fail(inst, text);
    }
    return;
  }
  updates = ldpc_lane_updates(m, d->raw) * (int64_t)(w[3] & 0xFFFF);
  floor_cycles = (updates + ABJ_MODEL_LANES - 1) / ABJ_MODEL_LANES;
  if ((int64_t)decode < floor_cycles || hazard > decode || bank > decode ||
      (d->fetched && (int64_t)decode > aw_cycle - d->fetch_cycle)) {
    snprintf(text, sizeof(text),
             "ring index %u tag 0x%08x: DECODE_CYCLES %u (at least %lld, at most %lld), HAZARD_STALLS %u, "
             "BANK_STALLS %u",
             d->index, w[0], decode, (long long)floor_cycles,
             (long long)(d->fetched ? aw_cycle - d->fetch_cycle : -1), hazard, bank);
    fail(inst, text);
  }
}

static int predict_status(int inst, const uint8_t *raw) {
  uint32_t w0 = raw32(raw, 0);
  switch (w0 & ABJ_D_OPCODE_MASK) {
    case ABJ_OP_LDPC:
      return ldpc_fields_ok(raw) ? ABJ_ST_OK : ABJ_ST_DESC_ERROR;
    case ABJ_OP_TURBO:
      return turbo_fields_ok(raw) ? ABJ_ST_OK : ABJ_ST_DESC_ERROR;
    case ABJ_OP_CODE_LOAD:
      if (!addr_ok(raw, 0x10)) return ABJ_ST_DESC_ERROR;
      return table_header_status(inst, raw);
    case ABJ_OP_LDPC_ENC:
      return enc_fields_ok(raw) ? ABJ_ST_OK : ABJ_ST_DESC_ERROR;
    default:
      return ABJ_ST_DESC_ERROR;
  }
}

/* Field checks alone. A CODE_LOAD header is not read. */
static int desc_check_raw(const uint8_t *raw) {
  switch (raw32(raw, 0) & ABJ_D_OPCODE_MASK) {
    case ABJ_OP_LDPC:
      return ldpc_fields_ok(raw) ? ABJ_ST_OK : ABJ_ST_DESC_ERROR;
    case ABJ_OP_TURBO:
      return turbo_fields_ok(raw) ? ABJ_ST_OK : ABJ_ST_DESC_ERROR;
    case ABJ_OP_CODE_LOAD:
      return addr_ok(raw, 0x10) ? ABJ_ST_OK : ABJ_ST_DESC_ERROR;
    case ABJ_OP_LDPC_ENC:
      return enc_fields_ok(raw) ? ABJ_ST_OK : ABJ_ST_DESC_ERROR;
    default:
      return ABJ_ST_DESC_ERROR;
  }
}

/* The same, for a descriptor placed in the shared memory */
int abj_model_desc_check(int64_t addr) {
  uint8_t raw[64];
  for (int i = 0; i < 64; i++) raw[i] = (uint8_t)abj_mem_read8(addr + i);
  return desc_check_raw(raw);
}

/* REGISTERS */
static uint32_t byte_mask(int strb) {
  uint32_t bm = 0;
  for (int i = 0; i < 4; i++)
    if (strb & (1 << i)) bm |= 0xFFu << (8 * i);
  return bm;
}

static uint32_t merge(uint32_t old, uint32_t data, uint32_t bm, uint32_t field) {
  return ((old & ~bm) | (data & bm)) & field;
}

static int ldpc_descriptor(const uint8_t *raw) {
  return (raw32(raw, 0) & 0xFF) == ABJ_OP_LDPC && ldpc_fields_ok(raw);
}

static int ldpc_pending(struct instance *m) {
  for (int q = 0; q < (int)ABJ_QUEUES; q++)
    for (unsigned i = 0; i < m->rings[q].count; i++)
      if (ldpc_descriptor(fifo_at(&m->rings[q], i)->raw)) return 1;
  return 0;
}

/* A CODE_LOAD with a good header may set its STATUS bit before its entry is written, for example
   while the entry waits behind earlier jobs or under QUIESCE. */
static int code_load_pending(int inst, int bg2) {
  struct instance *m = inst_get(inst);
  for (int q = 0; q < (int)ABJ_QUEUES; q++)
    for (unsigned i = 0; i < m->rings[q].count; i++) {
      const uint8_t *raw = fifo_at(&m->rings[q], i)->raw;
      if ((raw32(raw, 0) & 0xFF) == ABJ_OP_CODE_LOAD && ((raw32(raw, 0) & ABJ_D_BG2) != 0) == bg2 &&
          addr_ok(raw, 0x10) && table_header_status(inst, raw) == ABJ_ST_OK)
        return 1;
    }
  return 0;
}

static void doorbell(int inst, int q, uint32_t new_head) {
  struct instance *m = inst_get(inst);
  struct ring *r = &m->rings[q];
  uint32_t size = 1u << log2_clamp(r->size);
  uint64_t base = ring_base(r);
  uint16_t i = (uint16_t)r->head;
  while (i != (uint16_t)new_head) {
    struct desc_rec *d;
    if (r->count >= FIFO_DEPTH) {
      fail(inst, "model descriptor list overflow");
      break;
    }
    d = fifo_at(r, r->count++);
    memset(d, 0, sizeof(*d));
    d->index = i;
    d->override_status = -1;
    d->enabled_seen = r->enable != 0;
    for (unsigned b = 0; b < ABJ_DESC_BYTES; b++)
      d->raw[b] = (uint8_t)abj_mem_read8((int64_t)(base + (uint64_t)ABJ_DESC_BYTES * (i % size) + b));
    if (ldpc_descriptor(d->raw)) m->loader_active = 1;
    i++;
  }
  r->head = new_head & ABJ_INDEX_MASK;
}

static void abort_ring(int inst, int q) {
  struct ring *r = &inst_get(inst)->rings[q];
  r->enable = 0;
  r->abort_left = 0;
  for (unsigned i = 0; i < r->count; i++) {
    struct desc_rec *d = fifo_at(r, i);
    if (d->in_abort) continue;
    d->in_abort = 1;
    if (d->enabled_seen)
      d->allow_abort = 1;
    else
      d->strict_abort = 1;
  }
  for (unsigned i = 0; i < r->count; i++) r->abort_left += fifo_at(r, i)->in_abort ? 1 : 0;
  r->aborting = r->abort_left != 0;
  r->tail = r->head;
}

static int is_mapped(uint32_t a) {
  if (a <= ABJ_IRQ_TIMER) return 1;
  if (a >= ABJ_CPL_BASE_LO && a <= ABJ_CPL_CTRL) return 1;
  if (a == ABJ_LOADER_WAIT || a == ABJ_LOADER_WAIT_CLR) return 1;
  if (a >= 0x100 && a < 0x180 && (a & 0x1F) <= 0x18) return 1;
  return 0;
}

int abj_model_reg_write(int inst, int addr, int data_in, int strb) {
  struct instance *m = inst_get(inst);
  uint32_t a = (uint32_t)addr & 0xFFC;
  uint32_t data = (uint32_t)data_in;
  uint32_t bm = byte_mask(strb);
  if (!is_mapped(a)) return 2;

  if (a >= 0x100) {
    int q = (int)((a - 0x100) >> 5);
    struct ring *r = &m->rings[q];
    switch (a & 0x1F) {
      case 0x00:
        if (!r->enable && !r->aborting) r->base_lo = merge(r->base_lo, data, bm, ABJ_Q_BASE_LO_MASK);
        break;
      case 0x04:
        if (!r->enable && !r->aborting) r->base_hi = merge(r->base_hi, data, bm, ABJ_BASE_HI_MASK);
        break;
      case 0x08:
        if (!r->enable && !r->aborting) r->size = merge(r->size, data, bm, ABJ_SIZE_MASK);
        break;
      case 0x0C:
        doorbell(inst, q, merge(r->head, data, bm, ABJ_INDEX_MASK));
        break;
      case 0x14: {
        uint32_t v = data & bm;
        r->priority = merge(r->priority << ABJ_Q_CTRL_PRIORITY_SHIFT, data, bm, ABJ_Q_CTRL_PRIORITY_MASK) >>
                      ABJ_Q_CTRL_PRIORITY_SHIFT;
        if (v & ABJ_Q_CTRL_ABORT) {
          if (!r->aborting) abort_ring(inst, q);
        } else if ((bm & ABJ_Q_CTRL_ENABLE) && !r->aborting) {
          r->enable = (data & ABJ_Q_CTRL_ENABLE) != 0;
          if (r->enable) {
            r->fetch_stopped = 0;
            for (unsigned i = 0; i < r->count; i++) fifo_at(r, i)->enabled_seen = 1;
          }
        }
        break;
      }
      default:
        break;
    }
    return 0;
  }

  switch (a) {
    case ABJ_CTRL: m->ctrl = merge(m->ctrl, data, bm, ABJ_CTRL_QUIESCE); break;
    case ABJ_ERR_STATUS: m->err &= ~(data & bm); break;
    case ABJ_IRQ_ENABLE: m->irq_enable = merge(m->irq_enable, data, bm, ABJ_IRQ_MASK); break;
    case ABJ_JOB_TIMEOUT: m->job_timeout = merge(m->job_timeout, data, bm, 0xFFFFFFFFu); break;
    case ABJ_DRAIN_TIMEOUT: m->drain_timeout = merge(m->drain_timeout, data, bm, 0xFFFFFFFFu); break;
    case ABJ_IRQ_THRESHOLD:
      m->irq_threshold = merge(m->irq_threshold, data, bm, ABJ_IRQ_THRESHOLD_MASK);
      break;
    case ABJ_IRQ_TIMER: m->irq_timer = merge(m->irq_timer, data, bm, 0xFFFFFFFFu); break;
    case ABJ_CPL_BASE_LO:
      if (!m->cpl_enable) m->cpl_base_lo = merge(m->cpl_base_lo, data, bm, ABJ_CPL_BASE_LO_MASK);
      break;
    case ABJ_CPL_BASE_HI:
      if (!m->cpl_enable) m->cpl_base_hi = merge(m->cpl_base_hi, data, bm, ABJ_BASE_HI_MASK);
      break;
    case ABJ_CPL_SIZE:
      if (!m->cpl_enable) m->cpl_size = merge(m->cpl_size, data, bm, ABJ_SIZE_MASK);
      break;
    case ABJ_CPL_CONS: {
      uint32_t cons = merge(m->cpl_cons, data, bm, ABJ_INDEX_MASK);
      uint32_t size = 1u << log2_clamp(m->cpl_size);
      if (((m->cpl_prod - cons) & 0xFFFF) <= size) m->cpl_cons = cons;
      break;
    }
    case ABJ_LOADER_WAIT_CLR: m->loader_active = ldpc_pending(m); break;
    case ABJ_CPL_CTRL:
      if (bm & ABJ_CPL_CTRL_ENABLE) m->cpl_enable = (data & ABJ_CPL_CTRL_ENABLE) != 0;
      if (data & bm & ABJ_CPL_CTRL_RESTART) m->cpl_stopped = 0;
      break;
    default:
      break;
  }
  return 0;
}

/* Bits that move on their own (IDLE, BUSY, timer-driven CPL) are left out of the mask. */
int abj_model_reg_read(int inst, int addr, int *value, int *mask) {
  struct instance *m = inst_get(inst);
  uint32_t a = (uint32_t)addr & 0xFFC;
  uint32_t v = 0;
  uint32_t k = 0xFFFFFFFFu;
  uint32_t unacked = (m->cpl_prod - m->cpl_cons) & 0xFFFF;
  if (!is_mapped(a)) {
    *value = 0;
    *mask = (int)k;
    return 2;
  }
  if (a >= 0x100) {
    struct ring *r = &m->rings[(a - 0x100) >> 5];
    switch (a & 0x1F) {
      case 0x00: v = r->base_lo; break;
      case 0x04: v = r->base_hi; break;
      case 0x08: v = r->size; break;
      case 0x0C: v = r->head; break;
      case 0x10: v = r->tail & ABJ_INDEX_MASK; break;
      case 0x14: v = r->enable | r->priority << ABJ_Q_CTRL_PRIORITY_SHIFT; break;
      case 0x18:
        v = r->enable | (r->aborting ? ABJ_Q_STATUS_ABORTING : 0) |
            (r->fetch_stopped ? ABJ_Q_STATUS_FETCH_STOPPED : 0);
        break;
      default: break;
    }
  } else {
    switch (a) {
      case ABJ_ID: v = ABJ_ID_VALUE; break;
      case ABJ_CAPS: v = ABJ_CAPS_VALUE; break;
      case ABJ_CTRL: v = m->ctrl; break;
      case ABJ_STATUS:
        v = (m->cpl_stopped ? ABJ_STATUS_CPL_STOPPED : 0) | (m->bg_loaded[0] ? ABJ_STATUS_BG1_LOADED : 0) |
            (m->bg_loaded[1] ? ABJ_STATUS_BG2_LOADED : 0) | (m->fatal ? ABJ_STATUS_FATAL : 0);
        k &= ~(ABJ_STATUS_IDLE | ABJ_STATUS_BUSY);
        if (code_load_pending(inst, 0)) k &= ~ABJ_STATUS_BG1_LOADED;
        if (code_load_pending(inst, 1)) k &= ~ABJ_STATUS_BG2_LOADED;
        break;
      case ABJ_ERR_STATUS: v = m->err; break;
      case ABJ_IRQ_STATUS:
        v = (m->err ? ABJ_IRQ_ERR : 0) |
            ((m->irq_threshold != 0 && unacked >= m->irq_threshold) ? ABJ_IRQ_CPL : 0);
        if (m->irq_timer != 0 && unacked != 0 && !(v & ABJ_IRQ_CPL)) k &= ~ABJ_IRQ_CPL;
        break;
      case ABJ_IRQ_ENABLE: v = m->irq_enable; break;
      case ABJ_JOB_TIMEOUT: v = m->job_timeout; break;
      case ABJ_DRAIN_TIMEOUT: v = m->drain_timeout; break;
      case ABJ_IRQ_THRESHOLD: v = m->irq_threshold; break;
      case ABJ_IRQ_TIMER: v = m->irq_timer; break;
      case ABJ_CPL_BASE_LO: v = m->cpl_base_lo; break;
      case ABJ_CPL_BASE_HI: v = m->cpl_base_hi; break;
      case ABJ_CPL_SIZE: v = m->cpl_size; break;
      case ABJ_CPL_PROD: v = m->cpl_prod & 0xFFFF; break;
      case ABJ_CPL_CONS: v = m->cpl_cons; break;
      case ABJ_CPL_CTRL: v = m->cpl_enable; break;

      /* LOADER_WAIT stays 0 until a code block has been decoded since reset or the last clear.
         The access type of LOADER_WAIT_CLR gives no read value. */
      case ABJ_LOADER_WAIT:
        if (m->loader_active) k = 0;
        break;
      case ABJ_LOADER_WAIT_CLR: k = 0; break;
      default: break;
    }
  }
  *value = (int)v;
  *mask = (int)k;
  return 0;
}

/* DESCRIPTOR FETCH */
void abj_model_fetch_beat(int inst, int64_t beat_addr, int resp, int64_t cycle) {
  struct instance *m = inst_get(inst);
  uint64_t a = (uint64_t)beat_addr & ~31ull;
  char text[160];
  for (int q = 0; q < (int)ABJ_QUEUES; q++) {
    struct ring *r = &m->rings[q];
    uint32_t size = 1u << log2_clamp(r->size);
    uint64_t base = ring_base(r);
    unsigned slot;
    unsigned half;
    struct desc_rec *d = NULL;
    if (a < base || a >= base + (uint64_t)ABJ_DESC_BYTES * size) continue;
    /* Beats that arrive after a fetch error belong to dropped descriptors. */
    if (r->fetch_stopped && !r->aborting) return;
    slot = (unsigned)((a - base) / ABJ_DESC_BYTES);
    half = (unsigned)((a - base) / 32) & 1;
    for (unsigned i = 0; i < r->count && !d; i++) {
      struct desc_rec *c = fifo_at(r, i);
      if (c->index % size == slot && c->halves != 3 && !(c->halves & (1 << half))) d = c;
    }
    for (unsigned i = 0; i < r->count && !d; i++) {
      struct desc_rec *c = fifo_at(r, i);
      if (c->index % size == slot) {
        d = c;
        d->halves = 0;
        d->fetch_resp = 0;
        d->fetched = 0;
      }
    }
    if (!d) {
      snprintf(text, sizeof(text), "ring %d fetched slot %u, which holds no posted descriptor", q, slot);
      fail(inst, text);
      return;
    }
    d->halves |= 1 << half;
    if ((resp == 2 || resp == 3) && d->fetch_resp == 0) d->fetch_resp = resp;
    if (d->halves == 3) {
      d->fetched = 1;
      d->fetch_cycle = cycle;
      if (d->fetch_resp) {
        int after = 0;
        r->tail = (uint16_t)(d->index + 1);
        r->fetch_stopped = 1;
        m->err |= ABJ_ERR_FETCH(q);
        for (unsigned i = 0; i < r->count; i++) {
          struct desc_rec *c = fifo_at(r, i);
          if (after) {
            c->halves = 0;
            c->fetch_resp = 0;
            c->fetched = 0;
          }
          if (c == d) after = 1;
        }
      } else if ((uint16_t)(d->index + 1 - r->tail) < 0x8000) {
        r->tail = (uint16_t)(d->index + 1);
      }
    }
    return;
  }
  snprintf(text, sizeof(text), "descriptor fetch at 0x%llx lies in no ring", (unsigned long long)a);
  fail(inst, text);
}

/* The testbench reports STATUS.FATAL once it has seen it */
void abj_model_drain_timeout(int inst) {
  struct instance *m = inst_get(inst);
  m->fatal = 1;
  m->err |= ABJ_ERR_DRAIN_TIMEOUT;
}

/* JOB STARTS AND ARBITRATION ORDER
   The testbench reports every job start with its cycle. A ring starts its descriptors in ring
   order. No port shows the cycle in which arbitration picked a job, so each start is given the
   earliest cycle that the pick can have had. That is the latest of the cycle after the previous
   pick, the cycle in which the descriptor can have become ready, READY_AFTER cycles after its
   last beat, and the cycle of the B response that freed a slot of its side. With the order check
   on, a ring that arbitration passed over must not have had its head surely ready by that cycle,
   unless it may have waited for a reason that the model cannot rule out: a job of the ring that
   may have ended behind an older one, a slot of the other side, or a busy engine. Such a start is
   counted as open rather than guessed.
   A passed head counts as surely ready only READY_LATEST cycles after its last beat. Read data of
   running jobs can be delivered ahead of the descriptor's beats and hold its readiness back by up
   to ten cycles, and no port shows this, so a head passed from READY_AFTER cycles on and before
   READY_LATEST leaves the start open too. */
static struct desc_rec *first_unstarted(struct ring *r) {
  for (unsigned i = 0; i < r->count; i++)
    if (!fifo_at(r, i)->started) return fifo_at(r, i);
  return NULL;
}

static struct desc_rec *first_started(struct ring *r) {
  return r->count != 0 && fifo_at(r, 0)->started ? fifo_at(r, 0) : NULL;
}

static unsigned started_open(struct ring *r) {
  unsigned n = 0;
  for (unsigned i = 0; i < r->count; i++) n += fifo_at(r, i)->started ? 1u : 0u;
  return n;
}

static int encode_side(const struct desc_rec *d) {
  return !d->fetch_resp && (raw32(d->raw, 0) & 0xFF) == ABJ_OP_LDPC_ENC;
}

/* JOB SLOTS */
static int slot_free(const struct instance *m, int side) {
  return m->slots_held[side] < SIDE_SLOTS && m->slots_held[0] + m->slots_held[1] < ALL_SLOTS;
}

static void slot_release(struct instance *m, int side, int64_t cycle) {
  int was_free[2] = {slot_free(m, 0), slot_free(m, 1)};
  if (m->slots_held[side] > 0) m->slots_held[side]--;
  for (int k = 0; k < 2; k++)
    if (!was_free[k] && slot_free(m, k)) m->slot_free_from[k] = cycle;
  if (!m->slots_known && m->slots_held[0] + m->slots_held[1] == 0) {
    m->slots_known = 1;
    m->slot_free_from[0] = LONG_AGO;
    m->slot_free_from[1] = LONG_AGO;
  }
}

/* A start can be reported ahead of an entry's B response taken in the same cycle, so a side that
   looks full here had its slot freed in the start's own cycle. */
static int64_t earliest_pick(const struct instance *m, const struct desc_rec *d, int64_t cycle) {
  int side = encode_side(d);
  int64_t pick = m->last_pick == LONG_AGO ? LONG_AGO : m->last_pick + 1;
  if (d->fetched && d->fetch_cycle + READY_AFTER > pick) pick = d->fetch_cycle + READY_AFTER;
  if (m->slots_known) {
    int64_t free_from = slot_free(m, side) ? m->slot_free_from[side] : cycle;
    if (free_from > pick) pick = free_from;
  }
  return pick;
}

/* An entry is written only once its job is ready, so a job whose entry AW came before the pick
   was ready at the pick. Entries with a later AW may belong to jobs that were not. */
static unsigned entries_since(const struct ring *r, int64_t pick) {
  return (r->entry_aw[0] >= pick ? 1u : 0u) + (r->entry_aw[1] >= pick ? 1u : 0u);
}

static int head_may_wait(int inst, int r, const struct desc_rec *h, const struct desc_rec *d, int64_t pick) {
  struct instance *m = inst_get(inst);
  uint32_t opcode = raw32(h->raw, 0) & 0xFF;
  int runs = !h->fetch_resp && desc_check_raw(h->raw) == ABJ_ST_OK;
  if (started_open(&m->rings[r]) + entries_since(&m->rings[r], pick) >= 2) return 1;
  if (encode_side(h) != encode_side(d)) return 1;
  if (runs && opcode == ABJ_OP_LDPC_ENC) return 1;
  if (runs && opcode == ABJ_OP_CODE_LOAD) {
    if (m->code_load_aw >= pick) return 1;
    for (int q = 0; q < (int)ABJ_QUEUES; q++)
      for (unsigned i = 0; i < m->rings[q].count; i++) {
        const struct desc_rec *c = fifo_at(&m->rings[q], i);
        if (c->started && (raw32(c->raw, 0) & 0xFF) == ABJ_OP_CODE_LOAD) return 1;
      }
  }
  return 0;
}

static void order_check(int inst, int q, const struct desc_rec *d, int64_t cycle, int64_t pick) {
  struct instance *m = inst_get(inst);
  uint32_t p = m->rings[q].priority;
  char text[360];
  if (d->fetched && d->fetch_cycle + READY_AFTER > cycle) {
    snprintf(text, sizeof(text), "ring %d index %u started at %lld, %lld cycles after its last descriptor beat",
             q, d->index, (long long)cycle, (long long)(cycle - d->fetch_cycle));
    fail(inst, text);
  }
  for (int r = 0; r < (int)ABJ_QUEUES; r++) {
    struct ring *ring = &m->rings[r];
    const struct desc_rec *h;
    int passed;
    if (r == q) continue;
    h = first_unstarted(ring);
    if (!h || !h->fetched || h->fetch_cycle >= cycle) continue;
    passed = ring->priority > p;
    if (!passed && ring->priority == p && m->rr_last[p] >= 0) {
      for (int k = (m->rr_last[p] + 1) % 4; k != q; k = (k + 1) % 4)
        if (k == r) passed = 1;
    }
    if (!passed) continue;
    if (h->fetch_cycle + READY_LATEST <= pick && !head_may_wait(inst, r, h, d, pick)) {
      snprintf(text, sizeof(text),
               "ring %d index %u (priority %u) started at %lld and was picked at %lld or later, when ring %d "
               "(priority %u) had index %u ready by %lld (last beat at %lld)",
               q, d->index, p, (long long)cycle, (long long)pick, r, ring->priority, h->index,
               (long long)(h->fetch_cycle + READY_LATEST), (long long)h->fetch_cycle);
      fail(inst, text);
    } else {
      m->ambiguous++;
      if (model_verbose)
        printf("abj_model[%d]: ring %d index %u started at %lld (picked at %lld or later), ring %d index %u ready "
               "from %lld to %lld, order open\n",
               inst, q, d->index, (long long)cycle, (long long)pick, r, h->index,
               (long long)(h->fetch_cycle + READY_AFTER), (long long)(h->fetch_cycle + READY_LATEST));
    }
  }
  m->rr_last[p] = q;
  m->order_checked++;
}

void abj_model_job_start(int inst, int queue, int index, int64_t cycle) {
  struct instance *m = inst_get(inst);
  struct ring *r = &m->rings[(unsigned)queue % ABJ_QUEUES];
  struct desc_rec *d = first_unstarted(r);
  int64_t pick;
  char text[160];
  if (!d || d->index != (uint16_t)index) {
    snprintf(text, sizeof(text), "ring %d started index %u, expected %s %u", queue, (unsigned)(index & 0xFFFF),
             d ? "index" : "no start, pending", d ? d->index : r->count);
    fail(inst, text);
    return;
  }
  pick = earliest_pick(m, d, cycle);
  if (model_verbose)
    printf("abj_model[%d]: ring %d index %u started at %lld, picked at %lld or later, slots held %d %d\n", inst,
           queue, d->index, (long long)cycle, (long long)pick, m->slots_held[0], m->slots_held[1]);
  if (m->order_check) order_check(inst, queue, d, cycle, pick);
  m->last_pick = pick;
  m->slots_held[encode_side(d)]++;
  d->started = 1;
  d->start_number = m->starts++;
}

/* COMPLETIONS */
int abj_model_cpl_write(int inst, int64_t addr, int resp, int64_t aw_cycle, int64_t b_cycle) {
  struct instance *m = inst_get(inst);
  uint32_t size = 1u << log2_clamp(m->cpl_size);
  uint64_t expect_addr = cpl_base(m) + (uint64_t)ABJ_CPL_BYTES * (m->cpl_prod % size);
  uint32_t w[8];
  uint32_t e[5];
  uint32_t info_mask = 0xFFFFFF00u;
  int decoded = 0;
  int stopped;
  uint32_t opcode;
  int q;
  struct ring *r;
  struct desc_rec d;
  int status;
  int normal;
  int errors_before = model_errors;
  char text[240];

  if (model_verbose)
    printf("abj_model[%d]: completion write at 0x%llx response %d at %lld, CPL_PROD %u\n", inst,
           (unsigned long long)addr, resp, (long long)b_cycle, m->cpl_prod & 0xFFFF);

  /* Up to four entry writes are in flight, so the three entries after a failed one can still
     arrive once each. They are discarded and written again after RESTART. */
  if (m->cpl_discard && (uint64_t)addr != expect_addr) {
    for (unsigned k = 1; k < 4; k++) {
      if ((m->cpl_discard & (1u << k)) &&
          (uint64_t)addr == cpl_base(m) + (uint64_t)ABJ_CPL_BYTES * ((m->cpl_prod + k) % size)) {
        m->cpl_discard &= ~(1u << k);
        return 0;
      }
    }
  }
  if (m->cpl_stopped) {
    fail(inst, "completion write while completion writes are stopped");
    return 1;
  }
  m->cpl_discard = 0;
  if ((uint64_t)addr != expect_addr) {
    snprintf(text, sizeof(text), "completion written at 0x%llx, expected entry %u at 0x%llx",
             (unsigned long long)addr, m->cpl_prod & 0xFFFF, (unsigned long long)expect_addr);
    fail(inst, text);
  }
  /* A failed entry is written again after RESTART, and which B response frees its slot is not
     given, so slot times are not used again until every slot is free. */
  if (resp == 2 || resp == 3) {
    m->slots_known = 0;
    m->cpl_stopped = 1;
    m->cpl_discard = 0xE;
    m->err |= ABJ_ERR_CPL_WRITE;
    return model_errors != errors_before;
  }
  if (((m->cpl_prod - m->cpl_cons) & 0xFFFF) >= size) fail(inst, "completion written into a full ring");

  for (int i = 0; i < 8; i++) w[i] = (uint32_t)abj_mem_read32(addr + 4 * i);
  q = (int)((w[1] & ABJ_C_QUEUE_MASK) >> ABJ_C_QUEUE_SHIFT);
  r = &m->rings[q];
  if (r->count == 0) {
    snprintf(text, sizeof(text), "unexpected completion on ring %d: tag 0x%08x status %u index %u", q, w[0],
             w[1] & 0xFF, w[2] & 0xFFFF);
    fail(inst, text);
    m->cpl_prod = (m->cpl_prod + 1) & 0xFFFF;
    return 1;
  }
  d = *fifo_at(r, 0);
  r->first = (r->first + 1) % FIFO_DEPTH;
  r->count--;
  r->entry_aw[1] = r->entry_aw[0];
  r->entry_aw[0] = aw_cycle;
  if ((raw32(d.raw, 0) & 0xFF) == ABJ_OP_CODE_LOAD) m->code_load_aw = aw_cycle;
  if (d.started) slot_release(m, encode_side(&d), b_cycle);

  e[0] = raw32(d.raw, 4);
  e[1] = (uint32_t)q << ABJ_C_QUEUE_SHIFT | (raw32(d.raw, 0) & 0xFF) << ABJ_C_OPCODE_SHIFT;
  e[2] = d.index;
  e[3] = 0;
  e[4] = 0;
  status = (int)(w[1] & 0xFF);
  normal = predict_status(inst, d.raw);

  /* A decode is predicted only when nothing stopped the job */
  opcode = raw32(d.raw, 0) & 0xFF;
  if (!d.fetch_resp && d.override_status < 0 && !d.strict_abort && !(d.allow_abort && status == ABJ_ST_ABORTED)) {
    if (opcode == ABJ_OP_LDPC) normal = predict_ldpc(inst, d.raw, e, &decoded);
    if (opcode == ABJ_OP_TURBO) normal = predict_turbo(inst, d.raw, e, &decoded);
    if (opcode == ABJ_OP_LDPC_ENC) normal = predict_enc(inst, d.raw, status, e, &decoded);
  }
  if ((raw32(d.raw, 0) & 0xFF) == ABJ_OP_LDPC && (raw32(d.raw, 0) & ABJ_D_HARQ_MASK))
    info_mask &= ~ABJ_C_HARQ_INCOMPLETE;
  if (d.fetch_resp) {
    normal = d.fetch_resp == 2 ? ABJ_ST_SLVERR : ABJ_ST_DECERR;
    e[0] = 0;
    e[1] = (uint32_t)q << ABJ_C_QUEUE_SHIFT;
    info_mask = 0xFFFFFF00u;
  } else if (d.override_status >= 0) {
    normal = d.override_status;
  } else if (d.strict_abort) {
    normal = ABJ_ST_ABORTED;
  }
  if (status != normal && !(d.allow_abort && !d.fetch_resp && status == ABJ_ST_ABORTED)) {
    snprintf(text, sizeof(text), "ring %d index %u tag 0x%08x: status %d, expected %d%s", q, d.index,
             e[0], status, normal, d.allow_abort ? " or ABORTED" : "");
    fail(inst, text);
  }
  if (w[0] != e[0] || (w[1] & info_mask) != (e[1] & info_mask) || w[2] != e[2] || w[3] != e[3] ||
      w[4] != e[4]) {
    snprintf(text, sizeof(text),
             "ring %d index %u: entry %08x %08x %08x %08x %08x, expected %08x %08x %08x %08x %08x", q, d.index,
             w[0], w[1], w[2], w[3], w[4], e[0], e[1] | (uint32_t)normal, e[2], e[3], e[4]);
    fail(inst, text);
  }

  stopped = status == ABJ_ST_ABORTED || status == ABJ_ST_TIMEOUT || status == ABJ_ST_SLVERR || status == ABJ_ST_DECERR;
  if (opcode == ABJ_OP_TURBO && decoded && status == ABJ_ST_OK && normal == ABJ_ST_OK)
    check_turbo_counts(inst, &d, w, aw_cycle);
  else if (opcode == ABJ_OP_LDPC_ENC && (status == ABJ_ST_OK || status == ABJ_ST_NO_CODE_TABLE))
    check_enc_counts(inst, &d, w, aw_cycle);
  else if (!((opcode == ABJ_OP_LDPC || opcode == ABJ_OP_TURBO || opcode == ABJ_OP_LDPC_ENC) && stopped))
    check_counts(inst, &d, w, status == normal ? decoded : 0, aw_cycle);
  if (decoded && status == ABJ_ST_OK && opcode == ABJ_OP_LDPC) m->ldpc_decoded++;
  if (decoded && status == ABJ_ST_OK && opcode == ABJ_OP_TURBO) m->turbo_decoded++;
  if (status == ABJ_ST_OK && normal == ABJ_ST_OK && opcode == ABJ_OP_LDPC_ENC) m->enc_encoded++;
  if (status == ABJ_ST_OK && (raw32(d.raw, 0) & 0xFF) == ABJ_OP_CODE_LOAD) {
    int bg2 = (raw32(d.raw, 0) & ABJ_D_BG2) ? 1 : 0;
    m->bg_loaded[bg2] = 1;
    m->table_addr[bg2] = (uint64_t)raw32(d.raw, 0x10) | (uint64_t)raw32(d.raw, 0x14) << 32;
  }
  if (!d.fetch_resp && (status == ABJ_ST_SLVERR || status == ABJ_ST_DECERR)) m->err |= ABJ_ERR_AXI_JOB(q);
  if (d.in_abort && r->abort_left > 0 && --r->abort_left == 0) r->aborting = 0;
  if (!d.started) {
    snprintf(text, sizeof(text), "ring %d index %u completed without a start", q, d.index);
    fail(inst, text);
  }
  for (int k = 0; k < (int)ABJ_QUEUES; k++) {
    const struct desc_rec *h = k == q ? NULL : first_started(&m->rings[k]);
    if (h && d.started && h->start_number < d.start_number) {
      m->passed++;
      break;
    }
  }
  if (model_verbose)
    printf("abj_model[%d]: ring %d index %u tag 0x%08x status %d\n", inst, q, d.index, w[0], status);
  m->status_count[status & 15]++;
  m->completed++;
  m->cpl_prod = (m->cpl_prod + 1) & 0xFFFF;
  return model_errors != errors_before;
}
