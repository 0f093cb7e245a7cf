#include "model_event.h"

#include <math.h>
#include <string.h>

#define TICK_S 3.0e-9
#define V_LSB 0.5e-3
#define I_LSB 0.09375
#define SAMPLE_TICKS 8  /* one voltage-sample period, the re-solve grain */

void model_event_reset(model_event_t *event) { memset(event, 0, sizeof(*event)); }

/* The first reason recorded is the one logged */
void model_event_note(model_event_t *event, int reason) {
  if (event->open && event->fallback == MODEL_FALLBACK_NONE) event->fallback = reason;
}

/* TRIP */
int model_event_trip(model_event_t *event, const model_event_cfg_t *cfg, int run, int kill,
                     int oc_any, int win_ok, int isum_ok, int dir_up, int trip_ts, int i_base,
                     int di_cur) {
  double headroom = cfg->vin_code * 4.0 - cfg->vref / 2.0;
  if (!cfg->mode_tob || !run || event->open) return 0;

  model_event_reset(event);
  event->open = 1;
  event->dir_up = dir_up;
  event->trip_ts = trip_ts;
  event->i_base = i_base;
  if (kill || oc_any) {
    event->fallback = MODEL_FALLBACK_PROTECTION;
  } else if (!win_ok) {
    event->fallback = MODEL_FALLBACK_VOLT_INVALID;
  } else if (!isum_ok) {
    event->fallback = MODEL_FALLBACK_SUM_INVALID;
  } else if (headroom < cfg->headroom_mv) {
    event->fallback = MODEL_FALLBACK_HEADROOM;
  }
  if (event->fallback != MODEL_FALLBACK_NONE) {
    event->trip_fallback = 1;
    event->di_est = 0;
    return 1;
  }
  event->di_est = di_cur;
  event->i_work = i_base + di_cur;
  return 1;
}

/* DETECTOR BEATS DURING THE EVENT */
void model_event_chk(model_event_t *event, int running, int di_cap, int plaus_fault) {
  if (!event->open || !running) return;
  if (plaus_fault) {
    model_event_note(event, MODEL_FALLBACK_PLAUSIBILITY);
    return;
  }
  event->di_est = di_cap;
  event->i_work = event->i_base + di_cap;
}

void model_event_second(model_event_t *event, int running, int di_second) {
  if (!event->open) return;
  if (!running) {
    event->second_unsure = 1;
    return;
  }
  event->second = 1;
  event->di_est = di_second;
  event->i_work = event->i_base + di_second;
}

void model_event_fault(model_event_t *event, int oc_any, int kill_or_stop) {
  if (!event->open || !(oc_any || kill_or_stop)) return;
  model_event_note(event, MODEL_FALLBACK_PROTECTION);
  if (kill_or_stop) event->interrupted = 1;
}

/* SOLVE
   The solver's result for a request of the event, from the sample's codes
   and the event's working load current. */
int model_event_solve(model_event_t *event, const model_event_cfg_t *cfg, int seg, int tau,
                      int code, int isum, int second_half, model_cbs_solution_t *out) {
  model_cbs_state_t state;
  model_cbs_options_t options;
  model_cbs_plant_t plant = cfg->plant;
  int ticks;

  plant.vin_v = cfg->vin_code * 4e-3;
  plant.vref_v = cfg->vref * V_LSB;
  state.v = code * V_LSB;
  state.isum_a = isum * I_LSB;
  state.iload_a = event->i_work * I_LSB;
  state.tau_s = tau * TICK_S;
  state.slope_a_s = seg == 1 ? model_cbs_m1(&plant) : (seg == 2 ? -model_cbs_m2(&plant) : 0.0);
  model_cbs_options_init(&options);
  options.second_half = second_half;
  options.min_on_s = cfg->min_on * TICK_S;
  model_cbs_solve_ex(&plant, &state, &options, out, NULL);
  if (out->radicand_neg) model_event_note(event, MODEL_FALLBACK_RADICAND);
  ticks = (int)lround(out->t_on_s / TICK_S);
  return ticks;
}

/* RECORD TIMES
   The ideal controller from the plant's true state at the takeover, over the
   corners of the given uncertainty of the capacitor voltage and the load. The
   range is then widened by one voltage-sample period and by the solver's
   1 tick + 1%. */
int model_event_times(const model_event_cfg_t *cfg, double dcr_ohm, double vc_v, double isum_a,
                      double iload_a, double dv_tol_v, double di_tol_a,
                      model_event_record_t *record) {
  static const double corners[5][2] = {{0, 0}, {-1, -1}, {-1, 1}, {1, -1}, {1, 1}};
  model_cbs_plant_t plant = cfg->plant;
  double lo[3] = {1e30, 1e30, 1e30}, hi[3] = {0.0, 0.0, 0.0};
  int status = 0;

  plant.vin_v = cfg->vin_code * 4e-3;
  plant.vref_v = cfg->vref * V_LSB;
  for (int c = 0; c < 5; c++) {
    model_ideal_t ideal;
    double t[3];
    status |= model_ideal_from(&plant, dcr_ohm, vc_v + corners[c][0] * dv_tol_v, isum_a,
                               iload_a + corners[c][1] * di_tol_a, 0.01 * plant.vref_v, &ideal);
    t[0] = ideal.t_on_s / TICK_S;
    t[1] = ideal.t_hold_s / TICK_S;
    t[2] = ideal.t_off_s / TICK_S;
    for (int i = 0; i < 3; i++) {
      if (t[i] < lo[i]) lo[i] = t[i];
      if (t[i] > hi[i]) hi[i] = t[i];
    }
  }
  for (int i = 0; i < 3; i++) {
    double low = lo[i] * 0.99 - 1.0 - SAMPLE_TICKS;
    double high = hi[i] * 1.01 + 1.0 + SAMPLE_TICKS;
    record->t_lo[i] = low < 0.0 ? 0 : (int)floor(low);
    record->t_hi[i] = high > 8191.0 ? 8191 : (int)ceil(high);
  }
  return status;
}

/* CLOSE */
int model_event_close(model_event_t *event, int settled, model_event_record_t *record) {
  if (!event->open) return 0;
  if (!settled && !event->interrupted) model_event_note(event, MODEL_FALLBACK_NOT_SETTLED);
  record->dir_up = event->dir_up;
  record->fallback = event->fallback;
  record->di_est = event->di_est;
  record->second = event->second;
  record->second_unsure = event->second_unsure;
  record->interrupted = event->interrupted;
  record->overridden = !event->trip_fallback;
  if (event->trip_fallback) {
    for (int i = 0; i < 3; i++) record->t_lo[i] = record->t_hi[i] = 0;
  }
  event->open = 0;
  return 1;
}
