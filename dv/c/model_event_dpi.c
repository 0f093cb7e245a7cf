#include <stdio.h>
#include <string.h>

#include "model_event.h"

#ifdef __cplusplus
extern "C" {
#endif
int model_dpi_event_config(int mode_tob, int headroom_mv, int min_on, int phases, double l_nh,
                           double c_uf, double esr_uohm, int vin_code, int vref, int i_max,
                           int i_min, int t_on_max, int t_off_max, int t_hold_max);
int model_dpi_event_trip(int run, int kill, int oc_any, int win_ok, int isum_ok, int dir_up,
                         int trip_ts, int i_base, int di_cur);
int model_dpi_event_chk(int running, int di_cap, int plaus_fault);
int model_dpi_event_second(int running, int di_second);
int model_dpi_event_fault(int oc_any, int kill_or_stop);
int model_dpi_event_saturated(void);
int model_dpi_event_solve(int seg, int tau, int code, int isum, int second_half, int *t_on,
                          int *t_hold, int *t_off);
int model_dpi_event_times(double dcr_mohm, double vc_v, double isum_a, double iload_a,
                          double dv_tol_v, double di_tol_a);
int model_dpi_event_close(int settled);
int model_dpi_event_check(int dir_up, int fallback, int di_est, int t_on, int t_hold, int t_off,
                          int second, int interrupted, int takeover);
#ifdef __cplusplus
}
#endif

#define I_LSB 0.09375

static model_event_cfg_t config;
static model_event_t event;
static model_event_record_t record;
static int record_ready;

int model_dpi_event_config(int mode_tob, int headroom_mv, int min_on, int phases, double l_nh,
                           double c_uf, double esr_uohm, int vin_code, int vref, int i_max,
                           int i_min, int t_on_max, int t_off_max, int t_hold_max) {
  config.mode_tob = mode_tob;
  config.headroom_mv = headroom_mv;
  config.min_on = min_on;
  config.vin_code = vin_code;
  config.vref = vref;
  config.plant.phases = phases;
  config.plant.l_h = l_nh * 1e-9;
  config.plant.c_f = c_uf * 1e-6;
  config.plant.esr_ohm = esr_uohm * 1e-6;
  config.plant.vin_v = vin_code * 4e-3;
  config.plant.vref_v = vref * 0.5e-3;
  config.plant.i_max_a = i_max * I_LSB;
  config.plant.i_min_a = i_min * I_LSB;
  config.plant.t_on_max_s = t_on_max * 3e-9;
  config.plant.t_off_max_s = t_off_max * 3e-9;
  config.plant.t_hold_max_s = t_hold_max * 3e-9;
  return 0;
}

/* -1 when the trip opens no event, else the fallback reason at the trip */
int model_dpi_event_trip(int run, int kill, int oc_any, int win_ok, int isum_ok, int dir_up,
                         int trip_ts, int i_base, int di_cur) {
  memset(&record, 0, sizeof(record));
  record_ready = 0;
  if (!model_event_trip(&event, &config, run, kill, oc_any, win_ok, isum_ok, dir_up, trip_ts,
                        i_base, di_cur))
    return -1;
  return event.fallback;
}

int model_dpi_event_chk(int running, int di_cap, int plaus_fault) {
  model_event_chk(&event, running, di_cap, plaus_fault);
  return event.fallback;
}

int model_dpi_event_second(int running, int di_second) {
  model_event_second(&event, running, di_second);
  return event.second;
}

int model_dpi_event_fault(int oc_any, int kill_or_stop) {
  model_event_fault(&event, oc_any, kill_or_stop);
  return event.fallback;
}

int model_dpi_event_saturated(void) {
  model_event_note(&event, MODEL_FALLBACK_SATURATED);
  return event.fallback;
}

/* Returns the flags: bit 0 high side first, 1 limited, 2 cut, 3 radicand */
int model_dpi_event_solve(int seg, int tau, int code, int isum, int second_half, int *t_on,
                          int *t_hold, int *t_off) {
  model_cbs_solution_t sol;
  *t_on = model_event_solve(&event, &config, seg, tau, code, isum, second_half, &sol);
  *t_hold = (int)(sol.t_hold_s / 3e-9 + 0.5);
  *t_off = (int)(sol.t_off_s / 3e-9 + 0.5);
  return sol.high_first | sol.limited << 1 | sol.cut << 2 | sol.radicand_neg << 3;
}

int model_dpi_event_times(double dcr_mohm, double vc_v, double isum_a, double iload_a,
                          double dv_tol_v, double di_tol_a) {
  return model_event_times(&config, dcr_mohm * 1e-3, vc_v, isum_a, iload_a, dv_tol_v, di_tol_a,
                           &record);
}

int model_dpi_event_close(int settled) {
  record_ready = model_event_close(&event, settled, &record);
  return record_ready;
}

/* Compares a logged record with the prediction. Returns a mask of the fields
   that differ: bit 0 dir, 1 fallback, 2 di_est, 3 to 5 t_on, t_hold, t_off,
   6 second, 7 interrupted, 8 takeover, 9 no prediction. */
int model_dpi_event_check(int dir_up, int fallback, int di_est, int t_on, int t_hold, int t_off,
                          int second, int interrupted, int takeover) {
  int seen[3] = {t_on, t_hold, t_off};
  int mask = 0;
  if (!record_ready) return 1 << 9;
  if (dir_up != record.dir_up) mask |= 1 << 0;
  if (fallback != record.fallback) mask |= 1 << 1;
  if (di_est != record.di_est && !record.second_unsure) mask |= 1 << 2;
  for (int i = 0; i < 3; i++)
    if (seen[i] < record.t_lo[i] || seen[i] > record.t_hi[i]) mask |= 1 << (3 + i);
  if (second != record.second && !record.second_unsure) mask |= 1 << 6;
  if (interrupted != record.interrupted) mask |= 1 << 7;
  if (record.overridden ? (takeover <= 0 || takeover > MODEL_EVENT_TAKEOVER_MAX) : takeover != 0)
    mask |= 1 << 8;
  if (mask) {
    printf("event record: dir %d/%d fallback %d/%d di_est %d/%d second %d/%d interrupted %d/%d "
           "takeover %d (seen/expected)\n",
           dir_up, record.dir_up, fallback, record.fallback, di_est, record.di_est, second,
           record.second, interrupted, record.interrupted, takeover);
    printf("event record: t_on %d in %d..%d, t_hold %d in %d..%d, t_off %d in %d..%d\n", t_on,
           record.t_lo[0], record.t_hi[0], t_hold, record.t_lo[1], record.t_hi[1], t_off,
           record.t_lo[2], record.t_hi[2]);
  }
  return mask;
}
