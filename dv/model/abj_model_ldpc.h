#ifndef ABJ_MODEL_LDPC_H
#define ABJ_MODEL_LDPC_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* LIMITS */
#define ABJ_MODEL_MAX_Z        384
#define ABJ_MODEL_MAX_EDGES    316
#define ABJ_MODEL_MAX_ROWS     46
#define ABJ_MODEL_MAX_COLS     68
#define ABJ_MODEL_MAX_BITS     (ABJ_MODEL_MAX_COLS * ABJ_MODEL_MAX_Z)
#define ABJ_MODEL_LANES        128
#define ABJ_MODEL_MAX_LANDING  ((ABJ_MODEL_MAX_COLS - 2) * 4)
#define ABJ_MODEL_FILLER_LLR   31
#define ABJ_MODEL_DPI_MAX_E    131072
#define ABJ_MODEL_DPI_MAX_CRC  8448

/* CRC TYPES */
enum {
  ABJ_MODEL_CRC_NONE = 0,
  ABJ_MODEL_CRC_24A  = 1,
  ABJ_MODEL_CRC_24B  = 2,
  ABJ_MODEL_CRC_16   = 3
};

/* STATUS CODES */
enum {
  ABJ_MODEL_ST_OK            = 0,
  ABJ_MODEL_ST_DESC_ERROR    = 1,
  ABJ_MODEL_ST_UNSUPPORTED   = 2,
  ABJ_MODEL_ST_ABORTED       = 3,
  ABJ_MODEL_ST_TIMEOUT       = 4,
  ABJ_MODEL_ST_SLVERR        = 5,
  ABJ_MODEL_ST_DECERR        = 6,
  ABJ_MODEL_ST_NO_CODE_TABLE = 7,
  ABJ_MODEL_ST_TABLE_ERROR   = 8
};

/* MODEL RETURN CODES */
enum {
  ABJ_MODEL_OK         = 0,
  ABJ_MODEL_EARG       = -1,  /* a parameter outside the specification */
  ABJ_MODEL_EORDER     = -2,  /* order table fails its checks, a row not contiguous included (DESC_ERROR) */
  ABJ_MODEL_ETABLE     = -3,  /* edge word with a row or column outside the graph */
  ABJ_MODEL_ENOMEM     = -4,
  ABJ_MODEL_EMEM       = -5   /* a memory callback reported an AXI error */
};

/* LIFTING SIZES AND LANE LAYOUT */

/* Set index i_LS of 38.212 Table 5.3.2-1, or -1 when z is no lifting size. */
int abj_model_ldpc_set_index(int z);

/* Chunks per circulant, lanes per chunk and replicated lanes M. */
int abj_model_ldpc_chunks(int z, int *chunks, int *lanes, int *m);

/* k0 of 38.212 Table 5.4.2.1-2, bg is 1 or 2. */
int abj_model_ldpc_k0(int bg, int z, int ncb, int rv);

/* CRC */

/* Remainder of the bits (one per byte, 0 or 1) divided by the generator.
   A block with its CRC attached gives 0, a block without gives its parity. */
uint32_t abj_model_crc(int crc_type, const uint8_t *bits, int len);

/* RATE RECOVERY */

typedef struct {
  int bg;      /* 1 or 2 */
  int z;
  int kprime;
  int ncb;     /* 0 means the full N */
  int rv;
  int qm;
  int e;
} abj_ldpc_rr_args_t;

/* Soft values of the circular buffer positions 0..N-1 after step 5 (filler
   +31, positions without a value 0). harq_old, when not NULL, holds the
   stored soft values, combined before step 5. */
int abj_model_ldpc_rate_recover(const abj_ldpc_rr_args_t *args, const int8_t *in,
                                const int8_t *harq_old, int8_t *soft);

/* Codeword LLRs of bits 0..cols*Z-1 (punctured and positions past Ncb 0). */
int abj_model_ldpc_codeword_llr(const abj_ldpc_rr_args_t *args, const int8_t *soft,
                                int8_t *llr);

/* Landing rows of block columns 2 and up in the lane layout: lane i of row
   (col-2)*C + chunk holds element (i mod L)*C + chunk for i < M and 0 above.
   rows is filled with rows*128 bytes. Returns the number of rows. */
int abj_model_ldpc_landing_image(int bg, int z, const int8_t *llr, int8_t *rows);

/* HARQ buffer of one code block: 6 bits per position, little-endian bit
   string, filler written as 0. Returns the byte count ceil(6*Ncb/8). */
int abj_model_ldpc_harq_pack(const abj_ldpc_rr_args_t *args, const int8_t *soft,
                             uint8_t *bytes);
int abj_model_ldpc_harq_unpack(const abj_ldpc_rr_args_t *args, const uint8_t *bytes,
                               int8_t *soft);

/* CODE-BLOCK DECODE */

typedef struct {
  int bg;                 /* 1 or 2 */
  int z;
  int kprime;             /* bits covered by the CRC check */
  int layers;             /* 0 means every row */
  int offset;             /* 0..3 */
  int maxit;              /* 1..31 */
  int stop_syn;
  int stop_crc;
  int crc_type;           /* ABJ_MODEL_CRC_*, checked over bits 0..K'-1 */
  const uint32_t *edges;  /* code-table words of the job's set */
  int num_edges;
  const uint16_t *order;  /* NULL for row order */
  int order_len;
} abj_ldpc_cb_args_t;

typedef struct {
  int iterations;
  int syndrome_weight;
  int crc_ok;
} abj_ldpc_cb_result_t;

/* Fixed-point decode. llr has cols*Z values (6-bit range). hard receives
   cols*Z bits: P < 0 for columns of degree 2 or more, the channel sign for
   the others. post, when not NULL, receives P (degree-1 columns keep the
   LLR). */
int abj_model_ldpc_decode_cb(const abj_ldpc_cb_args_t *args, const int8_t *llr,
                             uint8_t *hard, int8_t *post, abj_ldpc_cb_result_t *result);

/* Same schedule with real-valued messages, no saturation and no clamp of
   the magnitudes. offset is in the units of llr. */
int abj_model_ldpc_decode_cb_float(const abj_ldpc_cb_args_t *args, const double *llr,
                                   double offset, uint8_t *hard,
                                   abj_ldpc_cb_result_t *result);

/* JOB MODEL */

/* Memory callbacks return 0 (OKAY), 2 (SLVERR) or 3 (DECERR). */
typedef int (*abj_model_mem_read_fn)(void *user, uint64_t addr, uint8_t *data, uint32_t len);
typedef int (*abj_model_mem_write_fn)(void *user, uint64_t addr, const uint8_t *data,
                                      uint32_t len);

typedef struct {
  uint64_t table_addr[2];  /* registered code tables of BG1 and BG2 */
  int table_valid[2];
  abj_model_mem_read_fn read;
  abj_model_mem_write_fn write;
  void *user;
} abj_model_ldpc_t;

typedef struct {
  int status;
  int opcode;
  uint32_t tag;
  int tb_crc_ok;
  int cb_crc_all;
  int harq_incomplete;
  int cb_done;
  int iterations;
  int max_iterations;
  uint32_t syndrome_weight;
} abj_model_ldpc_cpl_t;

/* Starts with no registered table. */
void abj_model_ldpc_init(abj_model_ldpc_t *model, abj_model_mem_read_fn read,
                         abj_model_mem_write_fn write, void *user);

/* Runs one descriptor of any opcode and makes the writes the engine makes,
   except the performance words. Returns ABJ_MODEL_OK, or ABJ_MODEL_EMEM
   after an AXI error (status SLVERR or DECERR, memory then not predicted). */
int abj_model_ldpc_job(abj_model_ldpc_t *model, const uint8_t desc[64],
                       abj_model_ldpc_cpl_t *cpl);

/* 32-byte completion entry, performance words 0. */
void abj_model_ldpc_cpl_pack(const abj_model_ldpc_cpl_t *cpl, int queue, int index,
                             uint8_t entry[32]);

/* DPI-C ENTRY POINTS
   Fixed-size unpacked arrays pass as plain C pointers, so none of these
   needs svdpi.h. Matching imports:

   import "DPI-C" function int abj_model_ldpc_decode_dpi(
     input int bg, input int z, input int kprime, input int layers,
     input int offset, input int maxit, input int stop_syn, input int stop_crc,
     input int crc_type, input int unsigned edges[316], input int num_edges,
     input shortint unsigned order[316], input int order_len,
     input byte llr[26112], output byte hard[26112], output byte post[26112],
     output int iterations, output int syndrome_weight, output int crc_ok);

   import "DPI-C" function int abj_model_ldpc_rate_recover_dpi(
     input int bg, input int z, input int kprime, input int ncb, input int rv,
     input int qm, input int e, input byte in_llr[131072], output byte llr[26112]);

   import "DPI-C" function int abj_model_ldpc_landing_dpi(
     input int bg, input int z, input byte llr[26112], output byte rows[33792]);

   import "DPI-C" function int abj_model_ldpc_chunks_dpi(
     input int z, output int chunks, output int lanes, output int m);

   import "DPI-C" function int unsigned abj_model_crc_dpi(
     input int crc_type, input byte bits[8448], input int len);

   Arrays are indexed as in C: llr[n] is codeword bit n, rows[128*r + i] is
   lane i of landing row r. */
int abj_model_ldpc_decode_dpi(int bg, int z, int kprime, int layers, int offset, int maxit,
                              int stop_syn, int stop_crc, int crc_type,
                              const uint32_t *edges, int num_edges, const uint16_t *order,
                              int order_len, const char *llr, char *hard, char *post,
                              int *iterations, int *syndrome_weight, int *crc_ok);
int abj_model_ldpc_rate_recover_dpi(int bg, int z, int kprime, int ncb, int rv, int qm, int e,
                                    const char *in_llr, char *llr);
int abj_model_ldpc_landing_dpi(int bg, int z, const char *llr, char *rows);
int abj_model_ldpc_chunks_dpi(int z, int *chunks, int *lanes, int *m);
uint32_t abj_model_crc_dpi(int crc_type, const char *bits, int len);

#ifdef __cplusplus
}
#endif

#endif
