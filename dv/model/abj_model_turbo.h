#ifndef ABJ_MODEL_TURBO_H
#define ABJ_MODEL_TURBO_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* LIMITS */
#define ABJ_TURBO_MAX_K       6144
#define ABJ_TURBO_MIN_K       40
#define ABJ_TURBO_SIZES       188
#define ABJ_TURBO_SISOS       8
#define ABJ_TURBO_STATES      8
#define ABJ_TURBO_WINDOW      32
#define ABJ_TURBO_MAX_M       (ABJ_TURBO_MAX_K / ABJ_TURBO_SISOS)
#define ABJ_TURBO_MAX_WINDOWS ((ABJ_TURBO_MAX_M + ABJ_TURBO_WINDOW - 1) / ABJ_TURBO_WINDOW)
#define ABJ_TURBO_TAIL        3
#define ABJ_TURBO_STREAM(k)   ((k) + 4)        /* bytes of each of d(0), d(1), d(2) */
#define ABJ_TURBO_MAX_IN      (3 * ABJ_TURBO_STREAM(ABJ_TURBO_MAX_K))
#define ABJ_TURBO_METRIC_INF  512              /* start metric of the excluded states */
#define ABJ_TURBO_EXT_MAX     127              /* sat8 of the stored extrinsic */
#define ABJ_TURBO_IN_MAX      31               /* sat6 of the channel bytes */

/* CRC SELECT, as the CRC_SEL field */
enum {
  ABJ_TURBO_CRC_NONE = 0,
  ABJ_TURBO_CRC_24A  = 1,
  ABJ_TURBO_CRC_24B  = 2
};

/* RETURN CODES */
enum {
  ABJ_TURBO_OK    = 0,
  ABJ_TURBO_EARG  = -1,  /* K not an LTE size, MAXIT 0, CRC_SEL 3 or a bad pointer */
  ABJ_TURBO_EMEM  = -2,  /* out of memory, or a memory callback reported an AXI error */
  ABJ_TURBO_ESTATE = -3  /* step-wise call before init */
};

/* QPP INTERLEAVER */

/* f1 and f2 of 36.212 Table 5.1.3-3 for K. Returns 0, or ABJ_TURBO_EARG when
   K is not one of the 188 sizes. */
int abj_model_turbo_qpp(int k, int *f1, int *f2);

/* K of table row index 0 to 187, or 0 outside. */
int abj_model_turbo_size(int index);

/* pi(i) = (f1 i + f2 i^2) mod K, no overflow for every K up to 6144. */
int abj_model_turbo_pi(int k, int f1, int f2, int i);

/* CRC
   Bits are one per byte (0 or 1), first bit first. */

/* Remainder of the K bits divided by the generator, 0 when the block passes. */
uint32_t abj_model_turbo_crc(int crc_sel, const uint8_t *bits, int len);

/* Writes the CRC of bits 0..len-25 into bits len-24..len-1. */
int abj_model_turbo_crc_attach(int crc_sel, uint8_t *bits, int len);

/* ENCODER
   36.212 section 5.1.3.2: d0, d1 and d2 receive K + 4 bits each, tail
   bits placed as section 5.1.3.2.2. bits holds K bits. */
int abj_model_turbo_encode(int k, int f1, int f2, const uint8_t *bits, uint8_t *d0, uint8_t *d1,
                           uint8_t *d2);

/* STEP-WISE DECODER
   One block of K bits between init and free. Each call of
   abj_model_turbo_half_iteration runs the next half-iteration, decoder 1 first.
   Half-iterations count from 1 as in the specification: odd ones are
   decoder 1, even ones decoder 2. Steps are numbered in the order of the
   decoder that runs: SISO j at step t (0 <= t < M, M = K/8) works on
   decoder step k = j*M + t, which is natural position k in decoder 1 and
   pi(k) in decoder 2. */

typedef struct abj_model_turbo abj_model_turbo_t;

typedef struct {
  int k;
  int f1;
  int f2;
  int ext_scale;  /* EXT_SCALE, sixteenths, 0 means 16 */
  int segments;   /* 0 means 8, the SISO count; other values only for model checks */
  int window;     /* 0 means 32; other values only for model checks */
} abj_model_turbo_cfg_t;

/* Per-step values of one SISO in fixed point. ls, lp and la are the inputs
   the SISO receives for the step (in_i of the SISO), le and hard its
   outputs (out_le_o, out_hard_o). */
typedef struct {
  int position;   /* natural position of the step */
  int row;        /* memory row: t in decoder 1, pi(k) mod M in decoder 2 */
  int lane;       /* memory lane: j in decoder 1, pi(k) div M in decoder 2 */
  int ls;
  int lp;
  int la;
  int e;          /* raw extrinsic, Lambda0 - Lambda1 */
  int le;         /* stored extrinsic, sat8(floor(e S / 16)) */
  int lambda;     /* a-posteriori value ls + la + e */
  int hard;       /* lambda < 0 */
} abj_model_turbo_step_t;

/* The same in the floating-point mode. */
typedef struct {
  int position;
  int row;
  int lane;
  double ls;
  double lp;
  double la;
  double e;
  double le;
  double lambda;
  int hard;
} abj_model_turbo_step_float_t;

abj_model_turbo_t *abj_model_turbo_new(void);
void abj_model_turbo_free(abj_model_turbo_t *turbo);

/* Fixed point. d0, d1 and d2 hold K + 4 signed bytes each, saturated to
   sat6 on entry. Clears every stored Le, alpha and beta vector. */
int abj_model_turbo_init(abj_model_turbo_t *turbo, const abj_model_turbo_cfg_t *cfg,
                         const int8_t *d0, const int8_t *d1, const int8_t *d2);

/* Floating point: the same schedule and windows with real-valued metrics,
   no saturation, Le = e S / 16 unrounded and channel values as given. */
int abj_model_turbo_init_float(abj_model_turbo_t *turbo, const abj_model_turbo_cfg_t *cfg,
                               const double *d0, const double *d1, const double *d2);

/* Runs the next half-iteration. Returns its decoder (1 or 2), or a negative
   return code. */
int abj_model_turbo_half_iteration(abj_model_turbo_t *turbo);

/* Half-iterations run since init. */
int abj_model_turbo_half_count(const abj_model_turbo_t *turbo);

/* Geometry: M and the window count of a segment. */
int abj_model_turbo_m(const abj_model_turbo_t *turbo);
int abj_model_turbo_windows(const abj_model_turbo_t *turbo);

/* Tail step i (0 to 2) of decoder 1 or 2 as (systematic, parity), in the
   units of the mode (sat6 values in fixed point). */
int abj_model_turbo_tail(const abj_model_turbo_t *turbo, int decoder, int i, int *sys, int *par);
int abj_model_turbo_tail_float(const abj_model_turbo_t *turbo, int decoder, int i, double *sys,
                               double *par);

/* Stored extrinsic values of decoder 1 or 2 by natural position, K values.
   Le1 is the La of decoder 2, Le2 that of decoder 1. */
int abj_model_turbo_get_le(const abj_model_turbo_t *turbo, int decoder, int *le);
int abj_model_turbo_get_le_float(const abj_model_turbo_t *turbo, int decoder, double *le);

/* Hard decisions of the last half-iteration by natural position, K bits. */
int abj_model_turbo_get_hard(const abj_model_turbo_t *turbo, uint8_t *hard);

/* Per-step values of SISO j at step t of the last half-iteration. The
   SISO emits them in increasing t. */
int abj_model_turbo_get_step(const abj_model_turbo_t *turbo, int siso, int t,
                             abj_model_turbo_step_t *step);
int abj_model_turbo_get_step_float(const abj_model_turbo_t *turbo, int siso, int t,
                                   abj_model_turbo_step_float_t *step);

/* State metrics of SISO j at step t of the last half-iteration: alpha_k and
   beta_(k+1) of decoder step k = j*M + t, absolute (the model does not
   normalize). State s is s1 + 2 s2 + 4 s3. */
int abj_model_turbo_get_metrics(const abj_model_turbo_t *turbo, int siso, int t, int64_t alpha[8],
                                int64_t beta[8]);

/* Start vectors stored for the next run of a decoder, written by the last
   run of that decoder (all 0 before its first run).
   alpha_start: alpha at the first step of segment j (1 to 7), reached by
   segment j - 1.
   beta_start: beta at the first step of window w of segment j, which is the
   end vector of the window before it (w > 0) or of the last window of
   segment j - 1 (w = 0, j > 0). Both are absolute. */
int abj_model_turbo_alpha_start(const abj_model_turbo_t *turbo, int decoder, int segment,
                                int64_t metric[8]);
int abj_model_turbo_beta_start(const abj_model_turbo_t *turbo, int decoder, int segment, int window,
                               int64_t metric[8]);

/* Largest spread max(s) - min(s) of any alpha or beta vector, and largest
   |beta(s) - beta(0)| of a stored beta start vector, since init. The
   specification bounds the spread below 2^11. */
int abj_model_turbo_spread(const abj_model_turbo_t *turbo, int64_t *metric_spread,
                           int64_t *beta_rel);

/* WHOLE BLOCK */

typedef struct {
  int k;
  int f1;
  int f2;
  int ext_scale;
  int stop_crc;
  int maxit;      /* 1 to 31 */
  int crc_sel;    /* ABJ_TURBO_CRC_* */
} abj_model_turbo_args_t;

typedef struct {
  int iterations;
  int crc_ok;     /* crc_sel is not 0 and the output passes it */
} abj_model_turbo_result_t;

/* Fixed point. in holds d(0), d(1), d(2) back to back, K + 4 bytes each, as
   at IN_ADDR. out receives K/8 bytes, bit b at bit 7 - (b mod 8) of byte
   b/8. hard, when not NULL, receives the K bits one per byte. */
int abj_model_turbo_decode(const abj_model_turbo_args_t *args, const int8_t *in, uint8_t *out,
                           uint8_t *hard, abj_model_turbo_result_t *result);

/* Floating point, in as above in real values. */
int abj_model_turbo_decode_float(const abj_model_turbo_args_t *args, const double *in, uint8_t *out,
                                 uint8_t *hard, abj_model_turbo_result_t *result);

/* JOB MODEL
   Memory callbacks return 0 (OKAY), 2 (SLVERR) or 3 (DECERR). */
typedef int (*abj_model_turbo_read_fn)(void *user, uint64_t addr, uint8_t *data, uint32_t len);
typedef int (*abj_model_turbo_write_fn)(void *user, uint64_t addr, const uint8_t *data,
                                  uint32_t len);

/* Status codes of the completion entry */
enum {
  ABJ_TURBO_ST_OK          = 0,
  ABJ_TURBO_ST_DESC_ERROR  = 1,
  ABJ_TURBO_ST_UNSUPPORTED = 2,
  ABJ_TURBO_ST_SLVERR      = 5,
  ABJ_TURBO_ST_DECERR      = 6
};

typedef struct {
  int status;
  int opcode;
  uint32_t tag;
  int crc_ok;       /* TB_CRC_OK and CB_CRC_ALL */
  int cb_done;
  int iterations;   /* ITERATIONS and MAX_ITERATIONS */
} abj_model_turbo_cpl_t;

/* Parses the fields of a 64-byte TURBO descriptor. Returns ABJ_TURBO_EARG
   when the descriptor fails its checks (DESC_ERROR). */
int abj_model_turbo_desc(const uint8_t desc[64], abj_model_turbo_args_t *args, uint64_t *in_addr,
                         uint64_t *out_addr, uint32_t *tag);

/* Runs one TURBO descriptor: reads IN_ADDR, decodes and writes the output
   bytes. */
int abj_model_turbo_job(const uint8_t desc[64], abj_model_turbo_read_fn read, abj_model_turbo_write_fn write,
                        void *user, abj_model_turbo_cpl_t *cpl);

/* 32-byte completion entry, performance words 0. */
void abj_model_turbo_cpl_pack(const abj_model_turbo_cpl_t *cpl, int queue, int index,
                              uint8_t entry[32]);

/* DPI-C ENTRY POINTS (abj_model_turbo_dpi.c)
   Fixed-size unpacked arrays pass as plain C pointers, so none of these
   needs svdpi.h. The input array holds d(0), d(1), d(2) back to back, K + 4
   bytes each; bits and output bytes are as in the functions above.

   import "DPI-C" function int abj_model_turbo_decode_dpi(
     input int k, input int f1, input int f2, input int ext_scale, input int stop_crc,
     input int maxit, input int crc_sel, input byte in_bytes[18444],
     output byte out_bytes[768], output int iterations, output int crc_ok);
   import "DPI-C" function int abj_model_turbo_encode_dpi(
     input int k, input int f1, input int f2, input byte bits[6144],
     output byte streams[18444]);
   import "DPI-C" function int abj_model_turbo_crc_attach_dpi(
     input int crc_sel, inout byte bits[6144], input int len);
   import "DPI-C" function int abj_model_turbo_qpp_dpi(
     input int k, output int f1, output int f2);
   import "DPI-C" function int abj_model_turbo_pi_dpi(
     input int k, input int f1, input int f2, input int i);

   Step-wise, one handle per block:

   import "DPI-C" function chandle abj_model_turbo_dpi_new();
   import "DPI-C" function void abj_model_turbo_dpi_free(input chandle h);
   import "DPI-C" function int abj_model_turbo_dpi_init(
     input chandle h, input int k, input int f1, input int f2, input int ext_scale,
     input byte in_bytes[18444]);
   import "DPI-C" function int abj_model_turbo_dpi_half(input chandle h);
   import "DPI-C" function int abj_model_turbo_dpi_step(
     input chandle h, input int siso, input int t, output int position, output int row,
     output int lane, output int ls, output int lp, output int la, output int e,
     output int le, output int hard);
   import "DPI-C" function int abj_model_turbo_dpi_le(
     input chandle h, input int decoder, input int position);
   import "DPI-C" function int abj_model_turbo_dpi_hard(input chandle h, input int position);
   import "DPI-C" function int abj_model_turbo_dpi_tail(
     input chandle h, input int decoder, input int i, output int sys, output int par);
   import "DPI-C" function int abj_model_turbo_dpi_alpha_start(
     input chandle h, input int decoder, input int segment, output int metric[8]);
   import "DPI-C" function int abj_model_turbo_dpi_beta_start(
     input chandle h, input int decoder, input int segment, input int window,
     output int metric[8]);

   Job level, for the top-level testbench. The inputs come from the shared
   memory model (abj_mem_read8), and the output bytes and their address are
   returned instead of written:

   import "DPI-C" function int abj_model_turbo_job_dpi(
     input byte desc[64], input int queue, input int index,
     output byte entry[32], output int out_len, output longint out_addr,
     output byte out_bytes[768]); */
int abj_model_turbo_decode_dpi(int k, int f1, int f2, int ext_scale, int stop_crc, int maxit,
                               int crc_sel, const char *in_bytes, char *out_bytes, int *iterations,
                               int *crc_ok);
int abj_model_turbo_encode_dpi(int k, int f1, int f2, const char *bits, char *streams);
int abj_model_turbo_crc_attach_dpi(int crc_sel, char *bits, int len);
int abj_model_turbo_qpp_dpi(int k, int *f1, int *f2);
int abj_model_turbo_pi_dpi(int k, int f1, int f2, int i);
void *abj_model_turbo_dpi_new(void);
void abj_model_turbo_dpi_free(void *handle);
int abj_model_turbo_dpi_init(void *handle, int k, int f1, int f2, int ext_scale,
                             const char *in_bytes);
int abj_model_turbo_dpi_half(void *handle);
int abj_model_turbo_dpi_step(void *handle, int siso, int t, int *position, int *row, int *lane,
                             int *ls, int *lp, int *la, int *e, int *le, int *hard);
int abj_model_turbo_dpi_le(void *handle, int decoder, int position);
int abj_model_turbo_dpi_hard(void *handle, int position);
int abj_model_turbo_dpi_tail(void *handle, int decoder, int i, int *sys, int *par);
int abj_model_turbo_dpi_alpha_start(void *handle, int decoder, int segment, int *metric);
int abj_model_turbo_dpi_beta_start(void *handle, int decoder, int segment, int window, int *metric);
int abj_model_turbo_job_dpi(const char *desc, int queue, int index, char *entry, int *out_len,
                            int64_t *out_addr, char *out_bytes);

#ifdef __cplusplus
}
#endif

#endif
