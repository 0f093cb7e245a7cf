#include "plant.h"

#include <math.h>
#include <string.h>

/* DEFAULT PLANT */
void plant_init(plant_t *plant) {
  memset(plant, 0, sizeof(*plant));
  for (int k = 0; k < PLANT_PHASES; k++) {
    plant->l_h[k] = 120e-9;
    plant->dcr_ohm[k] = 0.2e-3;
  }
  plant->c_f = 1000e-6;
  plant->esr_ohm = 0.3e-3;
  plant->vin_v = 12.0;
  plant->diode_v = 0.7;
  plant_stats_clear(plant);
}

void plant_set_phase(plant_t *plant, int phase, double l_h, double dcr_ohm) {
  plant->l_h[phase] = l_h;
  plant->dcr_ohm[phase] = dcr_ohm;
}

void plant_set_output(plant_t *plant, double c_f, double esr_ohm) {
  plant->c_f = c_f;
  plant->esr_ohm = esr_ohm;
}

void plant_set_vin(plant_t *plant, double vin_v) { plant->vin_v = vin_v; }

void plant_set_state(plant_t *plant, double vc_v, double i_each_a) {
  double isum = 0.0;
  for (int k = 0; k < PLANT_PHASES; k++) {
    plant->i_a[k] = i_each_a;
    isum += i_each_a;
  }
  plant->vc_v = vc_v;
  plant->vout_v = (vc_v + plant->esr_ohm * (isum - plant->iload_a)) / (1.0 + plant->esr_ohm * plant->load_g);
}

/* The load moves linearly from its present value to the target over edge_s. */
void plant_set_load(plant_t *plant, double target_a, double edge_s) {
  double ticks = edge_s / PLANT_TICK_S;
  plant->load_target_a = target_a;
  if (ticks < 1.0) {
    plant->iload_a = target_a;
    plant->load_step_a = 0.0;
  } else {
    plant->load_step_a = fabs(target_a - plant->iload_a) / ticks;
  }
}

/* zero or less removes the resistor */
void plant_set_resistor(plant_t *plant, double ohm) { plant->load_g = ohm > 0.0 ? 1.0 / ohm : 0.0; }

double plant_load_current(const plant_t *plant) {
  return plant->iload_a + plant->vout_v * plant->load_g;
}

/* ONE PHASE, ONE TICK */
static double phase_next(const plant_t *plant, int k, double i, double vout, int high, int low) {
  double l_h = plant->l_h[k];
  double drop = plant->dcr_ohm[k] * i;
  double vsw;

  if (high && !low) {
    vsw = plant->vin_v;
  } else if (low && !high) {
    vsw = 0.0;
  } else {
    /* Both switches off: a body diode carries the current until it reaches zero, then the phase
       stays at zero (DCM). An overlap never gets here because the driver model blocks it. */
    if (i > 0.0) {
      vsw = -plant->diode_v;
    } else if (i < 0.0) {
      vsw = plant->vin_v + plant->diode_v;
    } else {
      return 0.0;
    }
    double next = i + PLANT_TICK_S * (vsw - vout - drop) / l_h;
    if ((i > 0.0 && next < 0.0) || (i < 0.0 && next > 0.0)) next = 0.0;
    return next;
  }

  return i + PLANT_TICK_S * (vsw - vout - drop) / l_h;
}

/* STEP */
void plant_step(plant_t *plant, const uint16_t *gates, int ticks) {
  for (int t = 0; t < ticks; t++) {
    double isum_old = 0.0;
    double isum_new = 0.0;
    double iload_old = plant_load_current(plant);

    for (int k = 0; k < PLANT_PHASES; k++) {
      isum_old += plant->i_a[k];
      plant->i_a[k] = phase_next(plant, k, plant->i_a[k], plant->vout_v,
                                 PLANT_GATE_HIGH(gates[t], k), PLANT_GATE_LOW(gates[t], k));
      isum_new += plant->i_a[k];
    }

    /* load ramp */
    if (plant->iload_a < plant->load_target_a) {
      plant->iload_a += plant->load_step_a;
      if (plant->iload_a > plant->load_target_a || plant->load_step_a == 0.0)
        plant->iload_a = plant->load_target_a;
    } else if (plant->iload_a > plant->load_target_a) {
      plant->iload_a -= plant->load_step_a;
      if (plant->iload_a < plant->load_target_a || plant->load_step_a == 0.0)
        plant->iload_a = plant->load_target_a;
    }

    /* capacitor, trapezoidal in the tick; the resistor takes the previous output voltage */
    double iload_new = plant->iload_a + plant->vout_v * plant->load_g;
    double icap = 0.5 * (isum_old + isum_new) - 0.5 * (iload_old + iload_new);
    plant->vc_v += PLANT_TICK_S * icap / plant->c_f;
    plant->vout_v = (plant->vc_v + plant->esr_ohm * (isum_new - plant->iload_a)) /
                    (1.0 + plant->esr_ohm * plant->load_g);
    plant->ticks++;

    /* statistics */
    if (plant->vout_v < plant->stat_vmin) plant->stat_vmin = plant->vout_v;
    if (plant->vout_v > plant->stat_vmax) plant->stat_vmax = plant->vout_v;
    plant->stat_vsum += plant->vout_v;
    for (int k = 0; k < PLANT_PHASES; k++) {
      plant->stat_isum[k] += plant->i_a[k];
      if (plant->i_a[k] < plant->stat_imin[k]) plant->stat_imin[k] = plant->i_a[k];
      if (plant->i_a[k] > plant->stat_imax[k]) plant->stat_imax[k] = plant->i_a[k];
      if (plant->i_a[k] < plant->span_imin[k]) plant->span_imin[k] = plant->i_a[k];
      if (plant->i_a[k] > plant->span_imax[k]) plant->span_imax[k] = plant->i_a[k];
    }
    plant->stat_ticks++;
  }
}

/* Current of one phase after the first ticks of an interval that has not been stepped yet. The
   output voltage is held at its value at the interval start, which moves well under 1 mV in 8 ticks. */
double plant_peek_current(const plant_t *plant, int phase, const uint16_t *gates, int ticks) {
  double i = plant->i_a[phase];
  for (int t = 0; t < ticks; t++)
    i = phase_next(plant, phase, i, plant->vout_v, PLANT_GATE_HIGH(gates[t], phase),
                   PLANT_GATE_LOW(gates[t], phase));
  return i;
}

/* A span never taken before starts at the present current. */
void plant_span_take(plant_t *plant, int phase, double *imin, double *imax) {
  double lo = plant->span_imin[phase];
  double hi = plant->span_imax[phase];
  if (lo > hi) lo = hi = plant->i_a[phase];
  *imin = lo;
  *imax = hi;
  plant->span_imin[phase] = plant->i_a[phase];
  plant->span_imax[phase] = plant->i_a[phase];
}

void plant_stats_clear(plant_t *plant) {
  plant->stat_ticks = 0;
  plant->stat_vmin = 1e9;
  plant->stat_vmax = -1e9;
  plant->stat_vsum = 0.0;
  for (int k = 0; k < PLANT_PHASES; k++) {
    plant->stat_isum[k] = 0.0;
    plant->stat_imin[k] = 1e9;
    plant->stat_imax[k] = -1e9;
  }
}
