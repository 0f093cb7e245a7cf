#ifndef MODEL_EVENT_H
#define MODEL_EVENT_H

#include "model_cbs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Same numbering as fallback_e */
enum {
  MODEL_FALLBACK_NONE = 0,
  MODEL_FALLBACK_VOLT_INVALID = 1,
  MODEL_FALLBACK_SUM_INVALID = 2,
  MODEL_FALLBACK_PLAUSIBILITY = 3,
  MODEL_FALLBACK_HEADROOM = 4,
  MODEL_FALLBACK_RADICAND = 5,
  MODEL_FALLBACK_PROTECTION = 6,
  MODEL_FALLBACK_SATURATED = 7,
  MODEL_FALLBACK_NOT_SETTLED = 8
};

#define MODEL_EVENT_TAKEOVER_MAX 44  /* clocks from trip_ts, the latency budget */

/* Settings at the trip, as the committed registers hold them */
typedef struct {
  int mode_tob;      /* TOB or TOB_ADAPTIVE */
  int headroom_mv;
  int min_on;        /* ticks */
  int vin_code;      /* latest valid input voltage, 4 mV */
  int vref;          /* 0.5 mV */
  model_cbs_plant_t plant;
} model_event_cfg_t;

typedef struct {
  int open;
  int dir_up;
  int fallback;
  int trip_fallback;  /* the reason came at the trip, so no override ran */
  int di_est;
  int i_base;
  int i_work;
  int second;
  int second_unsure;  /* a second step came outside the override */
  int interrupted;
  int trip_ts;
} model_event_t;

/* Expected record, with the interval times as a range */
typedef struct {
  int dir_up;
  int fallback;
  int di_est;
  int second;
  int second_unsure;
  int interrupted;
  int overridden;  /* an override ran, so takeover and the times are not 0 */
  int t_lo[3];     /* t_on, t_hold, t_off */
  int t_hi[3];
} model_event_record_t;

void model_event_reset(model_event_t *event);
void model_event_note(model_event_t *event, int reason);

int model_event_trip(model_event_t *event, const model_event_cfg_t *cfg, int run, int kill,
                     int oc_any, int win_ok, int isum_ok, int dir_up, int trip_ts, int i_base,
                     int di_cur);
void model_event_chk(model_event_t *event, int running, int di_cap, int plaus_fault);
void model_event_second(model_event_t *event, int running, int di_second);
void model_event_fault(model_event_t *event, int oc_any, int kill_or_stop);

int model_event_solve(model_event_t *event, const model_event_cfg_t *cfg, int seg, int tau,
                      int code, int isum, int second_half, model_cbs_solution_t *out);

int model_event_times(const model_event_cfg_t *cfg, double dcr_ohm, double vc_v, double isum_a,
                      double iload_a, double dv_tol_v, double di_tol_a,
                      model_event_record_t *record);

int model_event_close(model_event_t *event, int settled, model_event_record_t *record);

#ifdef __cplusplus
}
#endif

#endif
