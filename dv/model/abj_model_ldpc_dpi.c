#include <stdlib.h>
#include <string.h>

#include "abj_model_ldpc.h"

/* The shared memory model of the testbench supplies the job inputs */
extern int abj_mem_read8(int64_t addr);

/* EXPECTED WRITES */

typedef struct {
  abj_model_ldpc_t model;
  int64_t *addr;
  unsigned char *data;
  int count;
  int capacity;
} dpi_state_t;

static int state_read(void *user, uint64_t addr, uint8_t *data, uint32_t len) {
  (void)user;
  for (uint32_t i = 0; i < len; i++) data[i] = (uint8_t)abj_mem_read8((int64_t)(addr + i));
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
  }
  return 0;
}

/* DPI ENTRY POINTS
   import "DPI-C" function chandle abj_model_ldpc_dpi_new(input int ldpc_enabled,
                                                          input int harq_enabled);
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

void *abj_model_ldpc_dpi_new(int ldpc_enabled, int harq_enabled) {
  dpi_state_t *state = (dpi_state_t *)calloc(1, sizeof(dpi_state_t));
  if (state == NULL) return NULL;
  abj_model_ldpc_init(&state->model, state_read, state_write, state);
  state->model.ldpc_enabled = ldpc_enabled;
  state->model.harq_enabled = harq_enabled;
  return state;
}

void abj_model_ldpc_dpi_free(void *handle) {
  dpi_state_t *state = (dpi_state_t *)handle;
  if (state == NULL) return;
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
