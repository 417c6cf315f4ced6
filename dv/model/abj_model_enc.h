#ifndef ABJ_MODEL_ENC_H
#define ABJ_MODEL_ENC_H

#include <stdint.h>

#include "abj_model_ldpc.h"

#ifdef __cplusplus
extern "C" {
#endif

/* LIMITS */
#define ABJ_MODEL_ENC_OPCODE          4
#define ABJ_MODEL_ENC_MAX_CB          255
#define ABJ_MODEL_ENC_MAX_K           8448

/* Array sizes of the DPI imports in abj_dpi_pkg. Verilator copies a fixed-size array argument
   element by element in generated code, so these stay small, and the DPI entry refuses a job
   whose payload or codeword would not fit. */
#define ABJ_MODEL_ENC_DPI_PAYLOAD     8448
#define ABJ_MODEL_ENC_DPI_TABLE       10144
#define ABJ_MODEL_ENC_DPI_OUT         32768

/* DESCRIPTOR */
typedef struct {
  int bg;          /* 1 or 2 */
  int rv;
  int qm;
  int tb_crc16;
  int z;
  int kprime;
  int ncb;         /* 0 means the full N */
  int num_cb;
  uint32_t e0;
  uint32_t e1;
  int e_switch;
  uint64_t in_addr;
  uint64_t out_addr;
} abj_enc_desc_t;

void abj_model_enc_parse(const uint8_t desc[64], abj_enc_desc_t *d);

/* ABJ_MODEL_ST_OK, or ABJ_MODEL_ST_DESC_ERROR when a field check of an LDPC_ENC descriptor
   fails (OPCODE included). */
int abj_model_enc_check(const uint8_t desc[64]);

/* Sizes of a descriptor that passed its checks: A/8 payload bytes, G codeword bits and E_r. */
int64_t abj_model_enc_payload_bytes(const abj_enc_desc_t *d);
int64_t abj_model_enc_codeword_bits(const abj_enc_desc_t *d);
uint32_t abj_model_enc_e(const abj_enc_desc_t *d, int r);

/* CODE TABLE */

/* Header check of CODE_LOAD for base graph bg: ABJ_MODEL_ST_OK or ABJ_MODEL_ST_TABLE_ERROR. */
int abj_model_enc_table_header(int bg, const uint8_t header[32]);

/* Byte offset and length of the edge array that a job of lifting size z reads. */
int abj_model_enc_edge_array(int bg, int z, uint32_t *offset, uint32_t *len);

/* Encoder of one base graph and lifting size, prepared from the edge words of the set.
   Returns NULL with *status ABJ_MODEL_ETABLE when the edges do not form a code of the
   38.212 structure (core rows 0 to 3 on the first four parity columns, an extension column
   per later row, a core that can be solved). */
typedef struct abj_enc_code abj_enc_code_t;

abj_enc_code_t *abj_model_enc_code_new(int bg, int z, const uint32_t *edges, int *status);
void abj_model_enc_code_free(abj_enc_code_t *code);

/* Codeword bits 0 to cols*Z-1 of one code block, one bit per byte. block holds c_0 to c_(K-1)
   with the filler bits at 0. */
int abj_model_enc_code_run(const abj_enc_code_t *code, const uint8_t *block, uint8_t *codeword);

/* STEPS OF A JOB */

/* Code blocks after CRC attachment and segmentation, K bits each, one bit per byte, filler 0. */
int abj_model_enc_segment(const abj_enc_desc_t *d, const uint8_t *payload, uint8_t *blocks);

/* Codeword of one code block from the edge words of its set, in one call. */
int abj_model_enc_ldpc(int bg, int z, const uint32_t *edges, const uint8_t *block,
                       uint8_t *codeword);

/* Bit selection and interleaving of one code block. d holds d_0 to d_(N-1), the codeword
   without its first 2Z bits, and f receives the E bits, one per byte. */
int abj_model_enc_rate_match(int bg, int z, int kprime, int ncb, int rv, int qm, uint32_t e,
                             const uint8_t *d, uint8_t *f);

/* Codeword bytes of a descriptor that passed its checks, ceil(G/8) of them. edges are the
   words of the set of the descriptor's Z. */
int abj_model_enc_run(const abj_enc_desc_t *d, const uint32_t *edges, const uint8_t *payload,
                      uint8_t *out);

/* JOB MODEL
   Reads the edge array from the registered table and the payload, and writes the codeword.
   cpl receives the status and CB_DONE. Returns ABJ_MODEL_OK, or ABJ_MODEL_EMEM after an AXI
   error. */
int abj_model_enc_job(abj_model_ldpc_t *model, const uint8_t desc[64], abj_model_ldpc_cpl_t *cpl);

/* DPI-C ENTRY POINTS
   Fixed-size arrays pass as plain C pointers, so these need no svdpi.h. Imports:

   import "DPI-C" function int abj_model_enc_job_dpi(
     input byte desc[64], input byte payload[8448], input byte code_table[10144],
     input int table_len, output byte out[32768]);

   import "DPI-C" function int abj_model_enc_sizes_dpi(
     input byte desc[64], output int payload_bytes, output int out_bytes);

   The job returns the completion status: ABJ_MODEL_ST_OK with ceil(G/8) bytes written to out,
   ABJ_MODEL_ST_DESC_ERROR, or ABJ_MODEL_ST_TABLE_ERROR when the header of the table image
   fails the CODE_LOAD check for the descriptor's base graph. It returns ABJ_MODEL_EARG when the
   payload or the codeword exceeds the array sizes above or table_len does not cover the edge
   array, and ABJ_MODEL_ETABLE when the edge words cannot be encoded. out is not written then.
   The sizes call returns the status of the descriptor checks and, when OK, A/8 and ceil(G/8). */
int abj_model_enc_job_dpi(const char *desc, const char *payload, const char *table, int table_len,
                          char *out);
int abj_model_enc_sizes_dpi(const char *desc, int *payload_bytes, int *out_bytes);

#ifdef __cplusplus
}
#endif

#endif
