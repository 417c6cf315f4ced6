#include <stdlib.h>
#include <string.h>

#include "abj_model_turbo.h"

/* BLOCK FUNCTIONS */

int abj_model_turbo_decode_dpi(int k, int f1, int f2, int ext_scale, int stop_crc, int maxit,
                               int crc_sel, const char *in_bytes, char *out_bytes,
                               int *iterations, int *crc_ok) {
  abj_model_turbo_args_t args = {k, f1, f2, ext_scale, stop_crc, maxit, crc_sel};
  abj_model_turbo_result_t result = {0, 0};
  int status = abj_model_turbo_decode(&args, (const int8_t *)in_bytes, (uint8_t *)out_bytes,
                                      NULL, &result);
  *iterations = result.iterations;
  *crc_ok = result.crc_ok;
  return status;
}

int abj_model_turbo_encode_dpi(int k, int f1, int f2, const char *bits, char *streams) {
  int n = ABJ_TURBO_STREAM(k);
  uint8_t *d = (uint8_t *)streams;
  return abj_model_turbo_encode(k, f1, f2, (const uint8_t *)bits, d, d + n, d + 2 * n);
}

int abj_model_turbo_crc_attach_dpi(int crc_sel, char *bits, int len) {
  return abj_model_turbo_crc_attach(crc_sel, (uint8_t *)bits, len);
}

int abj_model_turbo_qpp_dpi(int k, int *f1, int *f2) { return abj_model_turbo_qpp(k, f1, f2); }

int abj_model_turbo_pi_dpi(int k, int f1, int f2, int i) {
  return abj_model_turbo_pi(k, f1, f2, i);
}

/* STEP-WISE */

void *abj_model_turbo_dpi_new(void) { return abj_model_turbo_new(); }

void abj_model_turbo_dpi_free(void *handle) {
  abj_model_turbo_free((abj_model_turbo_t *)handle);
}

int abj_model_turbo_dpi_init(void *handle, int k, int f1, int f2, int ext_scale,
                             const char *in_bytes) {
  abj_model_turbo_cfg_t cfg = {k, f1, f2, ext_scale, 0, 0};
  const int8_t *in = (const int8_t *)in_bytes;
  int n = ABJ_TURBO_STREAM(k);
  if (abj_model_turbo_qpp(k, NULL, NULL) != ABJ_TURBO_OK) return ABJ_TURBO_EARG;
  return abj_model_turbo_init((abj_model_turbo_t *)handle, &cfg, in, in + n, in + 2 * n);
}

int abj_model_turbo_dpi_half(void *handle) {
  return abj_model_turbo_half_iteration((abj_model_turbo_t *)handle);
}

int abj_model_turbo_dpi_step(void *handle, int siso, int t, int *position, int *row, int *lane,
                             int *ls, int *lp, int *la, int *e, int *le, int *hard) {
  abj_model_turbo_step_t step;
  int status = abj_model_turbo_get_step((const abj_model_turbo_t *)handle, siso, t, &step);
  if (status != ABJ_TURBO_OK) return status;
  *position = step.position;
  *row = step.row;
  *lane = step.lane;
  *ls = step.ls;
  *lp = step.lp;
  *la = step.la;
  *e = step.e;
  *le = step.le;
  *hard = step.hard;
  return ABJ_TURBO_OK;
}

int abj_model_turbo_dpi_le(void *handle, int decoder, int position) {
  const abj_model_turbo_t *turbo = (const abj_model_turbo_t *)handle;
  int k = abj_model_turbo_m(turbo) * ABJ_TURBO_SISOS;
  if (position < 0 || position >= k || k == 0) return 0;
  int *le = (int *)malloc((size_t)k * sizeof(int));
  int value = 0;
  if (le != NULL && abj_model_turbo_get_le(turbo, decoder, le) == ABJ_TURBO_OK)
    value = le[position];
  free(le);
  return value;
}

int abj_model_turbo_dpi_hard(void *handle, int position) {
  const abj_model_turbo_t *turbo = (const abj_model_turbo_t *)handle;
  int k = abj_model_turbo_m(turbo) * ABJ_TURBO_SISOS;
  if (position < 0 || position >= k || k == 0) return 0;
  uint8_t *hard = (uint8_t *)malloc((size_t)k);
  int value = 0;
  if (hard != NULL && abj_model_turbo_get_hard(turbo, hard) == ABJ_TURBO_OK)
    value = hard[position];
  free(hard);
  return value;
}

int abj_model_turbo_dpi_tail(void *handle, int decoder, int i, int *sys, int *par) {
  return abj_model_turbo_tail((const abj_model_turbo_t *)handle, decoder, i, sys, par);
}

int abj_model_turbo_dpi_alpha_start(void *handle, int decoder, int segment, int *metric) {
  int64_t values[ABJ_TURBO_STATES];
  int status =
      abj_model_turbo_alpha_start((const abj_model_turbo_t *)handle, decoder, segment, values);
  for (int s = 0; s < ABJ_TURBO_STATES; s++) metric[s] = status == 0 ? (int)values[s] : 0;
  return status;
}

int abj_model_turbo_dpi_beta_start(void *handle, int decoder, int segment, int window,
                                   int *metric) {
  int64_t values[ABJ_TURBO_STATES];
  int status = abj_model_turbo_beta_start((const abj_model_turbo_t *)handle, decoder, segment,
                                          window, values);
  for (int s = 0; s < ABJ_TURBO_STATES; s++) metric[s] = status == 0 ? (int)values[s] : 0;
  return status;
}

/* JOB LEVEL
   The shared memory model of the testbench supplies the inputs, and the
   output is handed back instead of written. */
extern int abj_mem_read8(int64_t addr);

typedef struct {
  uint8_t *out;
  uint64_t addr;
  uint32_t len;
} job_sink_t;

static int job_read(void *user, uint64_t addr, uint8_t *data, uint32_t len) {
  (void)user;
  for (uint32_t i = 0; i < len; i++) data[i] = (uint8_t)abj_mem_read8((int64_t)(addr + i));
  return 0;
}

static int job_write(void *user, uint64_t addr, const uint8_t *data, uint32_t len) {
  job_sink_t *sink = (job_sink_t *)user;
  if (len > ABJ_TURBO_MAX_K / 8) return 2;
  memcpy(sink->out, data, len);
  sink->addr = addr;
  sink->len = len;
  return 0;
}

int abj_model_turbo_job_dpi(const char *desc, int queue, int index, char *entry, int *out_len,
                            int64_t *out_addr, char *out_bytes) {
  abj_model_turbo_cpl_t cpl;
  job_sink_t sink = {(uint8_t *)out_bytes, 0, 0};
  uint8_t raw[64];
  memcpy(raw, desc, sizeof(raw));
  int status = abj_model_turbo_job(raw, job_read, job_write, &sink, &cpl);
  abj_model_turbo_cpl_pack(&cpl, queue, index, (uint8_t *)entry);
  *out_len = (int)sink.len;
  *out_addr = (int64_t)sink.addr;
  return status;
}
