#ifndef ABJ_MODEL_FE_H
#define ABJ_MODEL_FE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define ABJ_MODEL_INSTANCES 2

/* REGION KINDS OF THE MEMORY MODEL */
enum abj_region_kind {
  ABJ_REGION_READ_RESP  = 0,  /* value is the R response */
  ABJ_REGION_WRITE_RESP = 1,  /* value is the B response */
  ABJ_REGION_READ_DELAY = 2,  /* value is extra cycles before R */
  ABJ_REGION_WRITE_DELAY = 3  /* value is extra cycles before B */
};

/* SHARED MEMORY */
void abj_mem_init(int seed);
void abj_mem_write8(int64_t addr, int data);
int abj_mem_read8(int64_t addr);
void abj_mem_write32(int64_t addr, int data);
int abj_mem_read32(int64_t addr);
void abj_mem_fill(int64_t addr, int len, int data);
int abj_mem_load(const char *path, int64_t addr);
int abj_mem_add_region(int port, int64_t lo, int64_t hi, int kind, int value);
void abj_mem_remove_region(int id);
void abj_mem_clear_regions(void);
int abj_mem_region_value(int port, int64_t beat_addr, int kind);
unsigned abj_rand(int stream);

/* REFERENCE MODEL */
void abj_model_reset(int inst);
int abj_model_reg_write(int inst, int addr, int data, int strb);
int abj_model_reg_read(int inst, int addr, int *value, int *mask);
void abj_model_fetch_beat(int inst, int64_t beat_addr, int resp, int64_t cycle);
int abj_model_cpl_write(int inst, int64_t addr, int resp, int64_t aw_cycle, int64_t b_cycle);
void abj_model_expect_status(int inst, int queue, int index, int status);
int abj_model_desc_check(int64_t addr);
void abj_model_set_order_check(int inst, int on);
void abj_model_job_start(int inst, int queue, int index, int64_t cycle);
int abj_model_pending(int inst);
int abj_model_pending_queue(int inst, int queue);
int abj_model_completed(int inst);
int abj_model_status_count(int inst, int status);
int abj_model_ambiguous(int inst);
int abj_model_order_checked(int inst);
int abj_model_passed(int inst);
int abj_model_errors(void);
int abj_model_prod(int inst);
int abj_model_ldpc_decoded(int inst);
int abj_model_turbo_decoded(int inst);
int abj_model_enc_encoded(int inst);
void abj_model_drain_timeout(int inst);
void abj_model_set_verbose(int on);

#ifdef __cplusplus
}
#endif

#endif
