#ifndef MODEL_COMP_H
#define MODEL_COMP_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MODEL_COMP_COEFS 7     /* b0 b1 b2 b3 a1 a2 a3 */
#define MODEL_COMP_ERR_TAPS 4
#define MODEL_COMP_OUT_TAPS 3
#define MODEL_COMP_AFRAC 20    /* a_i and the accumulator scale */
#define MODEL_COMP_DUTY_SHIFT 6 /* Q2.22 history to Q0.16 duty */
#define MODEL_COMP_RATE_MAX 4
#define MODEL_COMP_HIST_MAX 0x7FFFFF /* signed 24-bit history */

typedef struct {
  int rate_log2;
  uint32_t duty_min;
  uint32_t duty_max;
  int32_t coef[2][MODEL_COMP_COEFS];

  int64_t sum;                       /* valid codes of the open period */
  int count;
  int32_t err[MODEL_COMP_ERR_TAPS];  /* e[n-1] .. e[n-4], newest first */
  int32_t out[MODEL_COMP_OUT_TAPS];  /* u[n-1] .. u[n-3], Q2.22 */
  int err_step;                      /* COMP_STEP.STEP, 0 is off */
  int32_t held;                      /* limited code of the last valid beat */
  int held_valid;

  uint32_t duty;
  int bank;                          /* bank of the last update */
  int saturated;
  uint32_t updates;
} model_comp_t;

void model_comp_init(model_comp_t *comp);
void model_comp_config(model_comp_t *comp, int rate_log2, uint32_t duty_min,
                       uint32_t duty_max);
void model_comp_set_coef(model_comp_t *comp, int bank, int index, int32_t value);
void model_comp_preset(model_comp_t *comp, uint32_t duty);
void model_comp_flush(model_comp_t *comp);
void model_comp_step_limit(model_comp_t *comp, int step);

/* The code that a valid beat enters the average with, after the error step limit. */
int32_t model_comp_limit(model_comp_t *comp, uint32_t code, int run);

/* Feeds one verdict and returns 1 when it closes a control period. */
int model_comp_sample(model_comp_t *comp, uint32_t code, int ok, uint32_t vref,
                      int bank);

/* One update on an already averaged voltage. */
uint32_t model_comp_update(model_comp_t *comp, uint32_t v_avg, uint32_t vref,
                           int bank);

int32_t model_comp_sext24(uint32_t value);

#ifdef __cplusplus
}
#endif

#endif
