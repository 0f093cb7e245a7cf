#include <math.h>

#ifdef __cplusplus
extern "C" {
#endif

void pr_plant(double l_nh, double c_uf, double esr_uohm, double vin_mv, double vout_mv, int phases);
void pr_state(double i_amps);
void pr_load(double amps);
void pr_tick(int side);
int pr_isum_lsb(void);
int pr_vout_code(void);
int pr_load_lsb(void);
double pr_isum_amps(void);
double pr_load_amps(void);
int pr_slope(double l_nh, double volts);
int pr_inv_vin(double vin_mv);
int pr_esr_gain(double esr_uohm);

#ifdef __cplusplus
}
#endif

/* UNITS */
#define TICK_S 3.0e-9
#define AMPS_PER_LSB 0.09375
#define VOLTS_PER_LSB 0.5e-3

/* STAGE
   The summed inductor current of the active phases, the output capacitor with
   its ESR and a current load. Every active phase is switched together, as the
   override drives them. */
static double l_h;
static double c_f;
static double esr_ohm;
static double vin_v;
static int n_active;
static double i_sum;
static double i_load;
static double v_cap;
static double v_nominal;

void pr_plant(double l_nh, double c_uf, double esr_uohm, double vin_mv, double vout_mv, int phases) {
  l_h = l_nh * 1e-9;
  c_f = c_uf * 1e-6;
  esr_ohm = esr_uohm * 1e-6;
  vin_v = vin_mv * 1e-3;
  n_active = phases;
  v_nominal = vout_mv * 1e-3;
  v_cap = v_nominal;
  i_sum = 0.0;
  i_load = 0.0;
}

/* steady state at the nominal output with the given current */

void pr_state(double i_amps) {
  i_sum = i_amps;
  i_load = i_amps;
  v_cap = v_nominal;
}

void pr_load(double amps) { i_load = amps; }

static double vout(void) { return v_cap + esr_ohm * (i_sum - i_load); }

/* side: 0 current held, 1 high side, 2 low side */
void pr_tick(int side) {
  double i_old = i_sum;
  double drive = 0.0;
  if (side == 1)
    drive = vin_v - vout();
  else if (side == 2)
    drive = -vout();
  i_sum += n_active * drive / l_h * TICK_S;
  v_cap += 0.5 * (i_old + i_sum - 2.0 * i_load) * TICK_S / c_f;
}

int pr_isum_lsb(void) { return (int)lround(i_sum / AMPS_PER_LSB); }
int pr_vout_code(void) { return (int)lround(vout() / VOLTS_PER_LSB); }
int pr_load_lsb(void) { return (int)lround(i_load / AMPS_PER_LSB); }
double pr_isum_amps(void) { return i_sum; }
double pr_load_amps(void) { return i_load; }

/* PLANT TERMS
   The closed forms of the plant-terms unit for the fields the estimator reads. */
int pr_slope(double l_nh, double volts) {
  return (int)floor(volts / (l_nh * 1e-9) * TICK_S / AMPS_PER_LSB * 4096.0);
}

int pr_inv_vin(double vin_mv) { return (int)floor(4294967296.0 / vin_mv); }

int pr_esr_gain(double esr_uohm) { return (int)floor(24576.0 * esr_uohm / 125.0); }
