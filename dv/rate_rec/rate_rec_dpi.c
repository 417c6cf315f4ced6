#include <stdint.h>

#include "abj_model_ldpc.h"

/* CASE DATA
   The testbench passes one value per call and the arrays stay here, because a fixed-size
   array in a DPI import is copied element by element in the code Verilator generates. */
static char in_llr[ABJ_MODEL_DPI_MAX_E];
static char llr[ABJ_MODEL_MAX_BITS];
static char rows[ABJ_MODEL_MAX_LANDING * ABJ_MODEL_LANES];

void rate_rec_set_llr(int index, int value) {
  if (index >= 0 && index < ABJ_MODEL_DPI_MAX_E) in_llr[index] = (char)value;
}

/* Rate recovery and landing image of one code block. Returns 0, or the model's status, or -1
   when the image has no row. */
int rate_rec_model(int bg, int z, int kprime, int ncb, int rv, int qm, int e) {
  int status = abj_model_ldpc_rate_recover_dpi(bg, z, kprime, ncb, rv, qm, e, in_llr, llr);
  if (status != ABJ_MODEL_OK) return status;
  return abj_model_ldpc_landing_dpi(bg, z, llr, rows) > 0 ? 0 : -1;
}

/* Lane of a landing row, or a value no 6-bit lane holds when the index is out of range. */
int rate_rec_row_lane(int row, int lane) {
  if (row < 0 || row >= ABJ_MODEL_MAX_LANDING || lane < 0 || lane >= ABJ_MODEL_LANES) return 1000;
  return rows[ABJ_MODEL_LANES * row + lane];
}
