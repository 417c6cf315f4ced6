#include <stdlib.h>
#include <string.h>

#include "abj_model_ldpc.h"

/* The shared memory model of the testbench supplies the job inputs */
extern int abj_mem_read8(int64_t addr);

/* EXPECTED WRITES
   Jobs are run at submission, before the engine has made the writes of earlier jobs. The model
   therefore reads memory through the writes it predicted for earlier jobs, so that a HARQ
   retransmission sees the buffer that the job before it writes. */

#define OVERLAY_BUCKETS 65536u

typedef struct overlay_byte {
  int64_t addr;
  unsigned char data;
  struct overlay_byte *next;
} overlay_byte_t;

typedef struct {
  abj_model_ldpc_t model;
  int64_t *addr;
  unsigned char *data;
  int count;
  int capacity;
  overlay_byte_t *overlay[OVERLAY_BUCKETS];
} dpi_state_t;

static unsigned overlay_bucket(int64_t addr) {
  return (unsigned)(((uint64_t)addr * 0x9E3779B97F4A7C15ull) >> 48) % OVERLAY_BUCKETS;
}

static overlay_byte_t *overlay_find(dpi_state_t *state, int64_t addr) {
  overlay_byte_t *b;
  for (b = state->overlay[overlay_bucket(addr)]; b != NULL; b = b->next)
    if (b->addr == addr) return b;
  return NULL;
}

static void overlay_put(dpi_state_t *state, int64_t addr, unsigned char data) {
  overlay_byte_t *b = overlay_find(state, addr);
  if (b == NULL) {
    unsigned bucket = overlay_bucket(addr);
    b = (overlay_byte_t *)malloc(sizeof(overlay_byte_t));
    if (b == NULL) return;
    b->addr = addr;
    b->next = state->overlay[bucket];
    state->overlay[bucket] = b;
  }
  b->data = data;
}

static int state_read(void *user, uint64_t addr, uint8_t *data, uint32_t len) {
  dpi_state_t *state = (dpi_state_t *)user;
  for (uint32_t i = 0; i < len; i++) {
    overlay_byte_t *b = overlay_find(state, (int64_t)(addr + i));
    data[i] = b != NULL ? b->data : (uint8_t)abj_mem_read8((int64_t)(addr + i));
  }
  return 0;
}

static int state_write(void *user, uint64_t addr, const uint8_t *data, uint32_t len) {
  dpi_state_t *state = (dpi_state_t *)user;
  if (state->count + (int)len > state->capacity) {
    int capacity = 2 * state->capacity + (int)len;
    int64_t *new_addr = (int64_t *)realloc(state->addr, sizeof(int64_t) * (size_t)capacity);
    if (new_addr != NULL) state->addr = new_addr;
    unsigned char *new_data = (unsigned char *)realloc(state->data, (size_t)capacity);
    if (new_data != NULL) state->data = new_data;
    if (new_addr == NULL || new_data == NULL) return 2;
    state->capacity = capacity;
  }
  for (uint32_t i = 0; i < len; i++) {
    state->addr[state->count] = (int64_t)(addr + i);
    state->data[state->count] = data[i];
    state->count++;
    overlay_put(state, (int64_t)(addr + i), data[i]);
  }
  return 0;
}

/* DPI ENTRY POINTS
   import "DPI-C" function chandle abj_model_ldpc_dpi_new();
   import "DPI-C" function void abj_model_ldpc_dpi_free(input chandle state);
   import "DPI-C" function int abj_model_ldpc_job_dpi(input chandle state, input byte desc[64],
                                                      input int queue, input int index,
                                                      output byte entry[32]);
   import "DPI-C" function int abj_model_ldpc_expected_count(input chandle state);
   import "DPI-C" function longint abj_model_ldpc_expected_addr(input chandle state, input int i);
   import "DPI-C" function int abj_model_ldpc_expected_data(input chandle state, input int i);

   Jobs run in completion order, so CODE_LOAD registrations carry over.
   Each job starts a new list of expected writes. The return value is the
   model status of abj_model_ldpc_job. */

void *abj_model_ldpc_dpi_new(void) {
  dpi_state_t *state = (dpi_state_t *)calloc(1, sizeof(dpi_state_t));
  if (state == NULL) return NULL;
  abj_model_ldpc_init(&state->model, state_read, state_write, state);
  return state;
}

void abj_model_ldpc_dpi_free(void *handle) {
  dpi_state_t *state = (dpi_state_t *)handle;
  if (state == NULL) return;
  for (unsigned k = 0; k < OVERLAY_BUCKETS; k++) {
    while (state->overlay[k] != NULL) {
      overlay_byte_t *b = state->overlay[k];
      state->overlay[k] = b->next;
      free(b);
    }
  }
  free(state->addr);
  free(state->data);
  free(state);
}

int abj_model_ldpc_job_dpi(void *handle, const char *desc, int queue, int index, char *entry) {
  dpi_state_t *state = (dpi_state_t *)handle;
  abj_model_ldpc_cpl_t cpl;
  uint8_t raw[64];
  memcpy(raw, desc, sizeof(raw));
  state->count = 0;
  int status = abj_model_ldpc_job(&state->model, raw, &cpl);
  abj_model_ldpc_cpl_pack(&cpl, queue, index, (uint8_t *)entry);
  return status;
}

int abj_model_ldpc_expected_count(void *handle) { return ((dpi_state_t *)handle)->count; }

int64_t abj_model_ldpc_expected_addr(void *handle, int i) {
  return ((dpi_state_t *)handle)->addr[i];
}

int abj_model_ldpc_expected_data(void *handle, int i) { return ((dpi_state_t *)handle)->data[i]; }
