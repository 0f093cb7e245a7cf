#ifndef MODEL_CTRL_H
#define MODEL_CTRL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MODEL_PHASES 8
#define MODEL_ONTIME_FRAC 4
#define MODEL_DUTY_BITS 16
#define MODEL_VREF_FRAC 24

/* MODULATOR */
typedef struct {
  uint32_t residue;  /* 4-bit error of the first-order dither */
} model_dither_t;

uint32_t model_ontime(uint32_t duty, uint32_t period);
void model_dither_reset(model_dither_t *dither);
uint32_t model_dither_step(model_dither_t *dither, uint32_t ontime, int enable);
uint32_t model_high_width(uint32_t whole_ticks, uint32_t dead_lh, uint32_t min_on);

/* REFERENCE */
uint64_t model_slew_step(uint32_t slew_uv_per_us);
uint64_t model_ramp_steps(uint32_t from_code, uint32_t to_code, uint32_t slew_uv_per_us);
uint64_t model_ramp_steps_fine(uint64_t from_fine, uint32_t to_code, uint32_t slew_uv_per_us);
uint32_t model_inv_vin(uint32_t vin_mv);
uint32_t model_preset_duty(uint32_t v_pre_code, uint32_t inv_vin);

/* PROTECTION */
enum {
  MODEL_FAULT_OC = 0,
  MODEL_FAULT_OV = 1,
  MODEL_FAULT_UV = 2,
  MODEL_FAULT_SENSOR = 3,
  MODEL_FAULT_DRIVER = 4
};

typedef struct {
  uint32_t kill;   /* kill_o high from */
  uint32_t low;    /* low sides off from */
  uint32_t all;    /* every gate off from */
} model_bound_t;

model_bound_t model_kill_bound(int fault_class, uint32_t min_on, uint32_t next_strobe);
uint32_t model_hiccup_clocks(uint32_t hiccup_units);

typedef struct {
  int retries;
  int latched;
} model_retry_t;

void model_retry_reset(model_retry_t *retry);
int model_retry_fault(model_retry_t *retry, int latch_class, uint32_t retry_limit);

/* COMMIT */
typedef struct {
  int pending;
} model_commit_t;

void model_commit_reset(model_commit_t *commit);
int model_commit_clock(model_commit_t *commit, int request, int enable, int wrap,
                       int event_open);

#ifdef __cplusplus
}
#endif

#endif
