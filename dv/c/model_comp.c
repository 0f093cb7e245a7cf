#include "model_comp.h"

#include <string.h>

static int64_t floor_shift(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -(((-value) - 1) >> shift) - 1;
}

int32_t model_comp_sext24(uint32_t value) {
  value &= 0xFFFFFFu;
  if (value & 0x800000u) return (int32_t)value - (int32_t)0x1000000;
  return (int32_t)value;
}

void model_comp_init(model_comp_t *comp) {
  memset(comp, 0, sizeof(*comp));
  comp->rate_log2 = 2;
  comp->duty_max = 0x8000;
}

void model_comp_config(model_comp_t *comp, int rate_log2, uint32_t duty_min,
                       uint32_t duty_max) {
  int rate = rate_log2 > MODEL_COMP_RATE_MAX ? MODEL_COMP_RATE_MAX : rate_log2;
  /* a new rate starts a fresh average */
  if (rate != comp->rate_log2) model_comp_flush(comp);
  comp->rate_log2 = rate;
  comp->duty_min = duty_min & 0xFFFFu;
  comp->duty_max = duty_max & 0xFFFFu;
}

void model_comp_set_coef(model_comp_t *comp, int bank, int index, int32_t value) {
  if (bank < 0 || bank > 1 || index < 0 || index >= MODEL_COMP_COEFS) return;
  comp->coef[bank][index] = model_comp_sext24((uint32_t)value);
}

/* Partial periods are dropped along with the error history. */
void model_comp_preset(model_comp_t *comp, uint32_t duty) {
  int i;
  duty &= 0xFFFFu;
  for (i = 0; i < MODEL_COMP_OUT_TAPS; i++)
    comp->out[i] = (int32_t)(duty << MODEL_COMP_DUTY_SHIFT);
  for (i = 0; i < MODEL_COMP_ERR_TAPS; i++) comp->err[i] = 0;
  comp->duty = duty;
  model_comp_flush(comp);
}

void model_comp_flush(model_comp_t *comp) {
  comp->sum = 0;
  comp->count = 0;
}

void model_comp_step_limit(model_comp_t *comp, int step) {
  comp->err_step = step & 0xFF;
}

int32_t model_comp_limit(model_comp_t *comp, uint32_t code, int run) {
  int32_t x = (int32_t)(code & 0xFFFu);
  int32_t step = comp->err_step;
  if (!comp->held_valid || !run || step == 0) comp->held = x;
  else if (x > comp->held + step) comp->held += step;
  else if (x < comp->held - step) comp->held -= step;
  else comp->held = x;
  comp->held_valid = 1;
  return comp->held;
}

uint32_t model_comp_update(model_comp_t *comp, uint32_t v_avg, uint32_t vref,
                           int bank) {
  const int32_t *coef = comp->coef[bank & 1];
  int64_t acc;
  int64_t x;
  int64_t out;
  int64_t step;
  int64_t entry;
  int64_t lo = (int64_t)comp->duty_min << MODEL_COMP_DUTY_SHIFT;
  int64_t hi = (int64_t)comp->duty_max << MODEL_COMP_DUTY_SHIFT;
  int32_t error = (int32_t)vref - (int32_t)v_avg;
  int i;

  /* error history, e[n] first */
  for (i = MODEL_COMP_ERR_TAPS - 1; i > 0; i--) comp->err[i] = comp->err[i - 1];
  comp->err[0] = error;

  acc = 0;
  for (i = 0; i < MODEL_COMP_ERR_TAPS; i++)
    acc += ((int64_t)coef[i] * comp->err[i]) * ((int64_t)1 << MODEL_COMP_AFRAC);
  for (i = 0; i < MODEL_COMP_OUT_TAPS; i++)
    acc -= (int64_t)coef[MODEL_COMP_ERR_TAPS + i] * comp->out[i];
  x = floor_shift(acc, MODEL_COMP_AFRAC);

  /* the integrator step g */
  step = 0;
  for (i = 0; i < MODEL_COMP_ERR_TAPS; i++) step += coef[i];
  step *= error;

  /* history entry: x, or x - g but no further in than the limit it passes */
  if (x > hi && step >= 0)
    entry = x - step > hi ? x - step : hi;
  else if (x < lo && step < 0)
    entry = x - step < lo ? x - step : lo;
  else
    entry = x;
  if (entry > MODEL_COMP_HIST_MAX) entry = MODEL_COMP_HIST_MAX;
  if (entry < -MODEL_COMP_HIST_MAX - 1) entry = -MODEL_COMP_HIST_MAX - 1;

  /* clamped output */
  out = x;
  comp->saturated = 0;
  /* the upper limit is applied last, so it wins when the limits cross */
  if (out < lo) {
    out = lo;
    comp->saturated = 1;
  }
  if (out > hi) {
    out = hi;
    comp->saturated = 1;
  }

  for (i = MODEL_COMP_OUT_TAPS - 1; i > 0; i--) comp->out[i] = comp->out[i - 1];
  comp->out[0] = (int32_t)entry;

  comp->duty = (uint32_t)(out >> MODEL_COMP_DUTY_SHIFT) & 0xFFFFu;
  comp->bank = bank & 1;
  comp->updates++;
  return comp->duty;
}

int model_comp_sample(model_comp_t *comp, uint32_t code, int ok, uint32_t vref,
                      int bank) {
  uint32_t v_avg;
  if (!ok) return 0;
  comp->sum += model_comp_limit(comp, code, 1);
  comp->count++;
  if (comp->count < (1 << comp->rate_log2)) return 0;
  v_avg = (uint32_t)(comp->sum >> comp->rate_log2);
  model_comp_flush(comp);
  model_comp_update(comp, v_avg, vref, bank);
  return 1;
}
