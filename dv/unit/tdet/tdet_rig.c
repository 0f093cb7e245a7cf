#include <math.h>
#include <stdint.h>
#include <string.h>

#include "adc.h"
#include "plant.h"

#define RIG_INTERVAL 8
#define RIG_VIN_PERIOD 64
#define RIG_VIN_PHASE 5
#define RIG_SETTLE_TICKS 399600 /* 1.2 ms, a whole number of 333-tick periods */

#ifdef __cplusplus
extern "C" {
#endif

void tr_init(int seed);
void tr_plant(double c_uf, double esr_uohm, double l_nh);
int tr_settle(double load_a);
void tr_load(double amps, double edge_ns);
void tr_dither(double amps);
void tr_clock(int *vout_stb, int *vout_code, int *iph_stb, int *iph_code, int *vin_stb,
              int *vin_code, int *gate_high, int *gate_low);
void tr_vadc(double noise_lsb, double outlier_rate, int outlier_lsb, double pair_fraction,
             double missing_rate);
void tr_vadc_kick(int lsb, int samples);
void tr_vadc_stuck(int samples);
void tr_vadc_drop(int strobes);
void tr_iadc_drop(int phase, int strobes);
double tr_vout(void);
double tr_iload(void);
double tr_uniform(void);

#ifdef __cplusplus
}
#endif

/* RIG STATE */
static plant_t plant;
static adc_rng_t rng;
static adc_rng_t pick_rng; /* choices of the test, apart from the converters' stream */
static adc_t vadc;
static adc_t iadc[PLANT_PHASES];
static adc_t vinadc;
static uint64_t tick;
static int vout_held;
static int iph_held[PLANT_PHASES];
static int vin_held;

/* bench modulator: trailing edge, interleaved, fixed on-time */
static const int mod_period = 333;
static const int mod_on = 28;
static const int mod_dead = 4;

/* load profile */
static double load_now;
static double load_target;
static double load_rate;
static double dither_amps;
static double dither_now;

/* voltage outliers placed by the test */
static int kick_lsb;
static int kick_left;

void tr_init(int seed) {
  plant_init(&plant);
  adc_rng_seed(&rng, (uint64_t)(uint32_t)seed);
  adc_rng_seed(&pick_rng, (uint64_t)(uint32_t)seed + 7919u);
  adc_init(&vadc, 0.5e-3, 0, 4095, RIG_INTERVAL, RIG_INTERVAL - 1);
  vadc.noise_lsb = 2.0;
  for (int k = 0; k < PLANT_PHASES; k++) {
    int period = RIG_INTERVAL + (int)(adc_rng_uniform(&rng) * 3.0);
    int offset = (int)(adc_rng_uniform(&rng) * period);
    adc_init(&iadc[k], 0.09375, 427, 1023, period, offset);
    iadc[k].noise_lsb = 1.0;
  }
  adc_init(&vinadc, 4e-3, 0, 4095, RIG_VIN_PERIOD, RIG_VIN_PHASE);
  vinadc.noise_lsb = 1.0;
  tick = 0;
  vout_held = 0;
  vin_held = 0;
  for (int k = 0; k < PLANT_PHASES; k++) iph_held[k] = 427;
  load_now = load_target = 0.0;
  load_rate = 0.0;
  dither_amps = 1.5;
  dither_now = 0.0;
  kick_lsb = 0;
  kick_left = 0;
}

void tr_plant(double c_uf, double esr_uohm, double l_nh) {
  plant_set_output(&plant, c_uf * 1e-6, esr_uohm * 1e-6);
  for (int k = 0; k < PLANT_PHASES; k++) plant_set_phase(&plant, k, l_nh * 1e-9, 0.2e-3);
}

static uint16_t gates_of(uint64_t at) {
  uint16_t word = 0;
  for (int k = 0; k < PLANT_PHASES; k++) {
    int position = (int)((at + (uint64_t)(k * mod_period / PLANT_PHASES)) % mod_period);
    if (position < mod_on) word |= (uint16_t)(1u << k);
    if (position >= mod_on + mod_dead && position < mod_period - mod_dead)
      word |= (uint16_t)(1u << (PLANT_PHASES + k));
  }
  return word;
}

/* One tick of the stage with the load profile */
static uint16_t stage_tick(void) {
  uint16_t gates = gates_of(tick);
  if (load_now < load_target) {
    load_now = load_rate > 0.0 && load_now + load_rate < load_target ? load_now + load_rate
                                                                    : load_target;
  } else if (load_now > load_target) {
    load_now = load_rate > 0.0 && load_now - load_rate > load_target ? load_now - load_rate
                                                                    : load_target;
  }
  if (tick % RIG_INTERVAL == 0 && dither_amps > 0.0)
    dither_now = dither_amps * (2.0 * adc_rng_uniform(&rng) - 1.0);
  plant.iload_a = load_now + dither_now;
  plant.load_target_a = plant.iload_a;
  plant.load_step_a = 0.0;
  plant_step(&plant, &gates, 1);
  tick++;
  return gates;
}

/* Runs the stage alone at a constant load until the ring of the output filter
   has died out, and returns the mean output voltage code of the last periods. */
int tr_settle(double load_a) {
  double sum = 0.0;
  int count = 0;
  load_target = load_now = load_a;
  load_rate = 0.0;
  for (int t = 0; t < RIG_SETTLE_TICKS; t++) {
    stage_tick();
    if (t >= RIG_SETTLE_TICKS - 10 * mod_period) {
      sum += plant.vout_v;
      count++;
    }
  }
  return (int)lround(sum / count / 0.5e-3);
}

void tr_load(double amps, double edge_ns) {
  double ticks = edge_ns / 3.0;
  load_target = amps;
  load_rate = ticks < 1.0 ? 0.0 : fabs(amps - load_now) / ticks;
  if (ticks < 1.0) load_now = amps;
}

void tr_dither(double amps) { dither_amps = amps; }

/* ONE CLOCK */
void tr_clock(int *vout_stb, int *vout_code, int *iph_stb, int *iph_code, int *vin_stb,
              int *vin_code, int *gate_high, int *gate_low) {
  int slot = (int)(tick % RIG_INTERVAL);
  uint64_t now = tick;
  uint16_t gates = stage_tick();
  *gate_high = gates & 0xff;
  *gate_low = (gates >> PLANT_PHASES) & 0xff;

  *vout_stb = 0;
  if (slot == RIG_INTERVAL - 1) {
    double volts = plant.vout_v;
    if (kick_left > 0) {
      volts += kick_lsb * 0.5e-3;
      kick_left--;
    }
    *vout_stb = adc_convert(&vadc, &rng, volts, &vout_held);
  }
  *vout_code = vout_held;

  *iph_stb = 0;
  for (int k = 0; k < PLANT_PHASES; k++) {
    if (!adc_due(&iadc[k], now)) continue;
    if (adc_convert(&iadc[k], &rng, plant.i_a[k], &iph_held[k])) *iph_stb |= 1 << k;
  }
  for (int k = 0; k < PLANT_PHASES; k++) iph_code[k] = iph_held[k];

  *vin_stb = 0;
  if (adc_due(&vinadc, now)) *vin_stb = adc_convert(&vinadc, &rng, plant.vin_v, &vin_held);
  *vin_code = vin_held;
}

/* CONVERTER SETTINGS */
void tr_vadc(double noise_lsb, double outlier_rate, int outlier_lsb, double pair_fraction,
             double missing_rate) {
  vadc.noise_lsb = noise_lsb;
  vadc.outlier_rate = outlier_rate;
  vadc.outlier_lsb = outlier_lsb;
  vadc.pair_fraction = pair_fraction;
  vadc.missing_rate = missing_rate;
}

void tr_vadc_kick(int lsb, int samples) {
  kick_lsb = lsb;
  kick_left = samples;
}

void tr_vadc_stuck(int samples) { vadc.stuck_left = samples; }
void tr_vadc_drop(int strobes) { vadc.missing_left = strobes; }
void tr_iadc_drop(int phase, int strobes) { iadc[phase].missing_left = strobes; }
double tr_vout(void) { return plant.vout_v; }
double tr_iload(void) { return plant_load_current(&plant); }
double tr_uniform(void) { return adc_rng_uniform(&pick_rng); }
