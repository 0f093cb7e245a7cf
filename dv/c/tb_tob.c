#include "model_cbs.h"
#include "plant.h"

#ifdef __cplusplus
extern "C" {
#endif

int tb_tob_ideal(int phases, double l_nh, double c_uf, double esr_mohm, double vin_v,
                 double vref_v, double i_max_a, double i_min_a, int t_on_max, int t_off_max,
                 int t_hold_max, double dcr_mohm, double i_from_a, double i_to_a, double edge_ns,
                 double delay_ns, double band_v, double *peak_v, double *settle_ns,
                 double *t_on_ns, double *t_off_ns, double *t_hold_ns, int *high_first);
void tb_tob_ideal_carriers(int period, int position0, int position1, int position2, int position3,
                           int position4, int position5, int position6, int position7);

#ifdef __cplusplus
}
#endif

#define TB_TOB_TICK_S 3.0e-9

/* CARRIERS FOR THE NEXT IDEAL RUN */
static int carrier_period;
static int carrier_position[PLANT_PHASES];

void tb_tob_ideal_carriers(int period, int position0, int position1, int position2, int position3,
                           int position4, int position5, int position6, int position7) {
  int positions[PLANT_PHASES] = {position0, position1, position2, position3,
                                 position4, position5, position6, position7};
  carrier_period = period;
  for (int k = 0; k < PLANT_PHASES; k++) carrier_position[k] = positions[k];
}

int tb_tob_ideal(int phases, double l_nh, double c_uf, double esr_mohm, double vin_v,
                 double vref_v, double i_max_a, double i_min_a, int t_on_max, int t_off_max,
                 int t_hold_max, double dcr_mohm, double i_from_a, double i_to_a, double edge_ns,
                 double delay_ns, double band_v, double *peak_v, double *settle_ns,
                 double *t_on_ns, double *t_off_ns, double *t_hold_ns, int *high_first) {
  model_cbs_plant_t plant;
  model_ideal_t ideal;
  int status;

  *peak_v = 0.0;
  *settle_ns = 0.0;
  *t_on_ns = 0.0;
  *t_off_ns = 0.0;
  *t_hold_ns = 0.0;
  *high_first = 0;

  plant.phases = phases;
  plant.l_h = l_nh * 1e-9;
  plant.c_f = c_uf * 1e-6;
  plant.esr_ohm = esr_mohm * 1e-3;
  plant.vin_v = vin_v;
  plant.vref_v = vref_v;
  plant.i_max_a = i_max_a;
  plant.i_min_a = i_min_a;
  plant.t_on_max_s = t_on_max * TB_TOB_TICK_S;
  plant.t_off_max_s = t_off_max * TB_TOB_TICK_S;
  plant.t_hold_max_s = t_hold_max * TB_TOB_TICK_S;
  status = model_ideal_step_carriers(&plant, dcr_mohm * 1e-3, i_from_a, i_to_a, edge_ns * 1e-9,
                                     delay_ns * 1e-9, band_v, carrier_period, carrier_position,
                                     &ideal);
  carrier_period = 0;
  *peak_v = ideal.peak_v;
  *settle_ns = ideal.settle_s * 1e9;
  *t_on_ns = ideal.t_on_s * 1e9;
  *t_off_ns = ideal.t_off_s * 1e9;
  *t_hold_ns = ideal.t_hold_s * 1e9;
  *high_first = ideal.high_first;
  return status;
}
