#include "model_ctrl.h"

/* MODULATOR */
uint32_t model_ontime(uint32_t duty, uint32_t period) {
  uint64_t product = (uint64_t)(duty & 0xFFFFu) * (period & 0x3FFu);
  return (uint32_t)(product >> (MODEL_DUTY_BITS - MODEL_ONTIME_FRAC));
}

void model_dither_reset(model_dither_t *dither) { dither->residue = 0; }

uint32_t model_dither_step(model_dither_t *dither, uint32_t ontime, int enable) {
  uint32_t mask = (1u << MODEL_ONTIME_FRAC) - 1u;
  uint32_t whole = ontime >> MODEL_ONTIME_FRAC;
  uint32_t sum;
  if (!enable) {
    dither->residue = 0;
    return whole;
  }
  sum = dither->residue + (ontime & mask);
  dither->residue = sum & mask;
  return whole + (sum >> MODEL_ONTIME_FRAC);
}

/* Pulse at the pins for an on-time of K whole ticks after its dead time. */
uint32_t model_high_width(uint32_t whole_ticks, uint32_t dead_lh, uint32_t min_on) {
  uint32_t dead = dead_lh ? dead_lh : 1u;
  uint32_t floor_width = min_on ? min_on : 1u;
  if (whole_ticks <= dead) return 0;
  return whole_ticks - dead > floor_width ? whole_ticks - dead : floor_width;
}

/* REFERENCE */
#define MODEL_SLEW_SCALE 25770u  /* 2^8 x 2^24 x 3 ns / 0.5 mV per uV/us */
#define MODEL_SLEW_SHIFT 8

uint64_t model_slew_step(uint32_t slew_uv_per_us) {
  return ((uint64_t)(slew_uv_per_us & 0xFFFFu) * MODEL_SLEW_SCALE) >> MODEL_SLEW_SHIFT;
}

uint64_t model_ramp_steps_fine(uint64_t from_fine, uint32_t to_code, uint32_t slew_uv_per_us) {
  uint64_t inc = model_slew_step(slew_uv_per_us);
  uint64_t to_fine = (uint64_t)to_code << MODEL_VREF_FRAC;
  uint64_t distance = from_fine > to_fine ? from_fine - to_fine : to_fine - from_fine;
  if (distance == 0 || inc == 0) return 1;
  return (distance + inc - 1) / inc;
}

uint64_t model_ramp_steps(uint32_t from_code, uint32_t to_code, uint32_t slew_uv_per_us) {
  return model_ramp_steps_fine((uint64_t)from_code << MODEL_VREF_FRAC, to_code, slew_uv_per_us);
}

uint32_t model_inv_vin(uint32_t vin_mv) {
  if (vin_mv == 0) return 0xFFFFFFu;
  return (uint32_t)((1ull << 32) / vin_mv);
}

uint32_t model_preset_duty(uint32_t v_pre_code, uint32_t inv_vin) {
  uint64_t duty = ((uint64_t)v_pre_code * inv_vin) >> 17;
  return duty > 0xFFFFu ? 0xFFFFu : (uint32_t)duty;
}

/* PROTECTION */
/* Clocks from the triggering strobe or pin edge. next_strobe is the spacing to
   the voltage sample that carries an OV or UV verdict. */
model_bound_t model_kill_bound(int fault_class, uint32_t min_on, uint32_t next_strobe) {
  model_bound_t bound;
  uint32_t on = min_on ? min_on : 1u;
  uint32_t kill = 3;
  switch (fault_class) {
    case MODEL_FAULT_OV:
    case MODEL_FAULT_UV: kill = next_strobe + 3; break;
    case MODEL_FAULT_SENSOR: kill = 1; break;
    default: kill = 3; break;
  }
  bound.kill = kill;
  bound.low = kill + 1;
  bound.all = kill + on;
  return bound;
}

uint32_t model_hiccup_clocks(uint32_t hiccup_units) {
  uint32_t clocks = (hiccup_units & 0xFFFFu) * 1024u;
  return clocks ? clocks : 1u;
}

void model_retry_reset(model_retry_t *retry) {
  retry->retries = 0;
  retry->latched = 0;
}

/* Returns 1 when the new fault latches, 0 when it starts a hiccup. */
int model_retry_fault(model_retry_t *retry, int latch_class, uint32_t retry_limit) {
  if (latch_class || (uint32_t)retry->retries == retry_limit) {
    retry->latched = 1;
    return 1;
  }
  retry->retries++;
  return 0;
}

/* COMMIT */
void model_commit_reset(model_commit_t *commit) { commit->pending = 0; }

int model_commit_clock(model_commit_t *commit, int request, int enable, int wrap,
                       int event_open) {
  int apply = 0;
  if (commit->pending && (!enable || (wrap && !event_open))) {
    commit->pending = 0;
    apply = 1;
  }
  if (request) commit->pending = 1;
  return apply;
}
