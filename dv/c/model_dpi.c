#include <stdint.h>

#include "model_comp.h"
#include "model_ctrl.h"

#ifdef __cplusplus
extern "C" {
#endif

int model_dpi_comp_reset(void);
int model_dpi_comp_config(int rate_log2, int duty_min, int duty_max);
int model_dpi_comp_coef(int bank, int index, int value);
int model_dpi_comp_limit(int code, int run, int step);
int model_dpi_comp_preset(int duty);
int model_dpi_comp_flush(void);
int model_dpi_comp_save(void);
int model_dpi_comp_restore(void);
int model_dpi_comp_update(int v_avg, int vref, int bank);
int model_dpi_comp_saturated(void);
int model_dpi_ontime(int duty, int period);
int model_dpi_dither_reset(int phase);
int model_dpi_dither_step(int phase, int ontime, int enable);
int model_dpi_slew_step(int slew_uv_per_us);
int model_dpi_ramp_steps(int from_code, int to_code, int slew_uv_per_us);
int model_dpi_kill_bound(int fault_class, int min_on, int next_strobe, int which);
int model_dpi_ramp_steps_fine(long long from_fine, int to_code, int slew_uv_per_us);

#ifdef __cplusplus
}
#endif

/* COMPENSATOR */
static model_comp_t comp_now;
static model_comp_t comp_saved;

int model_dpi_comp_reset(void) {
  model_comp_init(&comp_now);
  comp_saved = comp_now;
  return 0;
}

int model_dpi_comp_config(int rate_log2, int duty_min, int duty_max) {
  model_comp_config(&comp_now, rate_log2, (uint32_t)duty_min, (uint32_t)duty_max);
  return 0;
}

int model_dpi_comp_limit(int code, int run, int step) {
  model_comp_step_limit(&comp_now, step);
  return (int)model_comp_limit(&comp_now, (uint32_t)code, run);
}

int model_dpi_comp_coef(int bank, int index, int value) {
  model_comp_set_coef(&comp_now, bank, index, value);
  return 0;
}

int model_dpi_comp_preset(int duty) {
  model_comp_preset(&comp_now, (uint32_t)duty);
  return 0;
}

int model_dpi_comp_flush(void) {
  model_comp_flush(&comp_now);
  return 0;
}

/* Coefficients and limits are kept live across a restore. */
int model_dpi_comp_save(void) {
  comp_saved = comp_now;
  return 0;
}

int model_dpi_comp_restore(void) {
  int i;
  for (i = 0; i < MODEL_COMP_ERR_TAPS; i++) comp_now.err[i] = comp_saved.err[i];
  for (i = 0; i < MODEL_COMP_OUT_TAPS; i++) comp_now.out[i] = comp_saved.out[i];
  comp_now.duty = comp_saved.duty;
  comp_now.bank = comp_saved.bank;
  comp_now.updates = comp_saved.updates;
  return 0;
}

int model_dpi_comp_update(int v_avg, int vref, int bank) {
  return (int)model_comp_update(&comp_now, (uint32_t)v_avg, (uint32_t)vref, bank);
}

int model_dpi_comp_saturated(void) { return comp_now.saturated; }

/* MODULATOR */
static model_dither_t dither[MODEL_PHASES];

int model_dpi_ontime(int duty, int period) {
  return (int)model_ontime((uint32_t)duty, (uint32_t)period);
}

int model_dpi_dither_reset(int phase) {
  if (phase >= 0 && phase < MODEL_PHASES) model_dither_reset(&dither[phase]);
  return 0;
}

int model_dpi_dither_step(int phase, int ontime, int enable) {
  if (phase < 0 || phase >= MODEL_PHASES) return 0;
  return (int)model_dither_step(&dither[phase], (uint32_t)ontime, enable);
}

/* REFERENCE */
int model_dpi_slew_step(int slew_uv_per_us) {
  return (int)model_slew_step((uint32_t)slew_uv_per_us);
}

int model_dpi_ramp_steps(int from_code, int to_code, int slew_uv_per_us) {
  return (int)model_ramp_steps((uint32_t)from_code, (uint32_t)to_code, (uint32_t)slew_uv_per_us);
}

int model_dpi_ramp_steps_fine(long long from_fine, int to_code, int slew_uv_per_us) {
  return (int)model_ramp_steps_fine((uint64_t)from_fine, (uint32_t)to_code,
                                    (uint32_t)slew_uv_per_us);
}

/* PROTECTION */
/* which: 0 kill, 1 low sides off, 2 every gate off */
int model_dpi_kill_bound(int fault_class, int min_on, int next_strobe, int which) {
  model_bound_t bound =
      model_kill_bound(fault_class, (uint32_t)min_on, (uint32_t)next_strobe);
  if (which == 0) return (int)bound.kill;
  if (which == 1) return (int)bound.low;
  return (int)bound.all;
}
