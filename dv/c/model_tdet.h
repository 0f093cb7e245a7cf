#ifndef MODEL_TDET_H
#define MODEL_TDET_H

#ifdef __cplusplus
extern "C" {
#endif

/* SETTINGS, as the TDET_* registers hold them */
typedef struct {
  int th_high;
  int th_low;
  int slope_min;  /* Q5.10 voltage LSB per tick */
  int band;
  int count;
  int window;
  int plaus_rel;  /* 1/256 */
  int plaus_abs;  /* current LSB */
  int second_step;
  int second_count;
  int fit_window; /* W that a trip gives its fit, one clock behind window */
  int false_band; /* TDET_FALSE.BAND, 0 is off */
} model_tdet_cfg_t;

/* Plant terms in their register formats */
typedef struct {
  long long inv_esr;  /* Q8.12 */
  long long c_gain;   /* Q16.8 */
  long long esr_gain; /* Q0.20 */
  long long inv_tau;  /* Q0.28 */
} model_tdet_terms_t;

/* One beat at the detector input */
typedef struct {
  int run;
  int ok;
  int code;
  int ts;
  int vref;
  int isum;
  int isum_ok;
  int event_open;
  int i_work;
} model_tdet_in_t;

/* Prediction for that beat, to the bit. Held fields (dir_up, trip_ts, i_base,
   di_cur) carry the last trip's values on every valid beat. */
typedef struct {
  int ok;
  int dev;
  int slope;          /* Q5.10, of the window two valid samples back */
  double slope_exact; /* that window's slope in Q5.10 units before rounding */
  int win_ok;
  int i_load;

  int trip;
  int dir_up;
  int trip_ts;
  int i_base;
  int di_cur;

  int chk;
  int di_cap;
  int plaus_fault;
  int plaus_margin;   /* |di_cap - di_fit| minus the allowed margin */

  int second;
  int di_second;
  int second_held;    /* a counted sample that the second-step rules kept at zero */

  int false_trip;
  int dev_base;       /* pre-trip level of the last trip */
} model_tdet_out_t;

void model_tdet_init(void);
void model_tdet_config(const model_tdet_cfg_t *cfg);
void model_tdet_fit_window(int window);
void model_tdet_false_band(int band);
void model_tdet_terms(const model_tdet_terms_t *terms);
void model_tdet_beat(const model_tdet_in_t *in, model_tdet_out_t *out);

/* di_fit of the latest chk, which has no field of its own */
int model_tdet_di_fit(void);

/* Whether the model's detector is armed after the latest beat */
int model_tdet_armed(void);

/* Terms from the physical plant, for the closed-form cases */
void model_tdet_plant_terms(double c_uf, double esr_uohm, model_tdet_terms_t *terms);

/* Reset value of a TDET_* field from the register header, -1 for an unknown name */
int model_tdet_reset(const char *field);

#ifdef __cplusplus
}
#endif

#endif
