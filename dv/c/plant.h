#ifndef PLANT_H
#define PLANT_H

#include <stdint.h>

#define PLANT_PHASES 8
#define PLANT_TICK_S 3.0e-9

/* Gate word of one tick: bit k is the high side of phase k, bit 8+k the low side */
#define PLANT_GATE_HIGH(word, k) (((word) >> (k)) & 1u)
#define PLANT_GATE_LOW(word, k) (((word) >> (PLANT_PHASES + (k))) & 1u)

typedef struct {
  /* parameters */
  double l_h[PLANT_PHASES];
  double dcr_ohm[PLANT_PHASES];
  double c_f;
  double esr_ohm;
  double vin_v;
  double diode_v;

  /* state */
  double i_a[PLANT_PHASES];
  double vc_v;
  double vout_v;
  double iload_a;  /* current-source part */
  double load_g;   /* resistive part, siemens */
  uint64_t ticks;

  /* load ramp */
  double load_target_a;
  double load_step_a;  /* change per tick while ramping */

  /* statistics since plant_stats_clear */
  uint64_t stat_ticks;
  double stat_vmin;
  double stat_vmax;
  double stat_vsum;
  double stat_isum[PLANT_PHASES];
  double stat_imin[PLANT_PHASES];
  double stat_imax[PLANT_PHASES];

  /* per-phase extremes since plant_span_take */
  double span_imin[PLANT_PHASES];
  double span_imax[PLANT_PHASES];
} plant_t;

void plant_init(plant_t *plant);
void plant_set_phase(plant_t *plant, int phase, double l_h, double dcr_ohm);
void plant_set_output(plant_t *plant, double c_f, double esr_ohm);
void plant_set_vin(plant_t *plant, double vin_v);
void plant_set_state(plant_t *plant, double vc_v, double i_each_a);
void plant_set_load(plant_t *plant, double target_a, double edge_s);
void plant_set_resistor(plant_t *plant, double ohm);
double plant_load_current(const plant_t *plant);

void plant_step(plant_t *plant, const uint16_t *gates, int ticks);
double plant_peek_current(const plant_t *plant, int phase, const uint16_t *gates, int ticks);

void plant_stats_clear(plant_t *plant);
void plant_span_take(plant_t *plant, int phase, double *imin, double *imax);

#endif
