#include <stdint.h>

#include "abj_model_ldpc.h"

/* CASE DATA
   The testbench moves its data one value per call and the arrays stay here. A fixed-size
   array in a DPI import makes Verilator copy it element by element in generated code, which
   took most of the build time. */
static uint32_t edges[ABJ_MODEL_MAX_EDGES];
static uint16_t order[ABJ_MODEL_MAX_EDGES];
static char llr[ABJ_MODEL_MAX_BITS];
static char hard[ABJ_MODEL_MAX_BITS];
static char post[ABJ_MODEL_MAX_BITS];
static char crc_bits[ABJ_MODEL_DPI_MAX_CRC];

void ldpc_core_set_edge(int index, int word) {
  if (index >= 0 && index < ABJ_MODEL_MAX_EDGES) edges[index] = (uint32_t)word;
}

void ldpc_core_set_order(int index, int edge) {
  if (index >= 0 && index < ABJ_MODEL_MAX_EDGES) order[index] = (uint16_t)edge;
}

void ldpc_core_set_llr(int bit, int value) {
  if (bit >= 0 && bit < ABJ_MODEL_MAX_BITS) llr[bit] = (char)value;
}

/* DECODE */
int ldpc_core_decode(int bg, int z, int kprime, int layers, int offset, int maxit,
                     int stop_syn, int stop_crc, int crc_type, int num_edges, int order_len,
                     int *iterations, int *syndrome_weight, int *crc_ok) {
  return abj_model_ldpc_decode_dpi(bg, z, kprime, layers, offset, maxit, stop_syn, stop_crc,
                                   crc_type, edges, num_edges, order, order_len, llr, hard,
                                   post, iterations, syndrome_weight, crc_ok);
}

int ldpc_core_hard(int bit) {
  return (bit >= 0 && bit < ABJ_MODEL_MAX_BITS) ? hard[bit] : -1;
}

/* CRC */
void ldpc_core_set_crc_bit(int index, int value) {
  if (index >= 0 && index < ABJ_MODEL_DPI_MAX_CRC) crc_bits[index] = (char)value;
}

int ldpc_core_crc(int crc_type, int len) {
  if (len < 0 || len > ABJ_MODEL_DPI_MAX_CRC) return -1;
  return (int)abj_model_crc_dpi(crc_type, crc_bits, len);
}
