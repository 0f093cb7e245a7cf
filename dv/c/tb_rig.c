#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "adc.h"
#include "plant.h"

#define RIG_INTERVAL 8  /* clocks per voltage sample */
#define RIG_VIN_PERIOD 64
#define RIG_VIN_PHASE 5

#ifdef __cplusplus
extern "C" {
#endif

void tb_rig_init(int seed);
void tb_rig_clock(int pwmh, int pwml, int *vout_stb, int *vout_code, int *iph_stb, int *iph_code,
                  int *vin_stb, int *vin_code, int *drv_fault);

void tb_plant_phase(int phase, double l_nh, double dcr_mohm);
void tb_plant_output(double c_uf, double esr_mohm);
void tb_plant_vin(double vin_v);
void tb_plant_prebias(double vout_v);
void tb_plant_state(double vout_v, double i_each_a);
void tb_load(double amps, double edge_ns);
void tb_load_resistor(double ohm);
double tb_vout(void);
double tb_iph(int phase);
double tb_iload(void);
long long tb_clock(void);

void tb_stats_clear(void);
double tb_stats_vmin(void);
double tb_stats_vmax(void);
double tb_stats_vmean(void);
double tb_stats_imean(int phase);
double tb_stats_imin(int phase);
double tb_stats_imax(int phase);
void tb_iph_span(int phase, double *imin, double *imax);
double tb_iph_sample_gain(void);

void tb_track_start(double target_v, double band_v);
double tb_track_peak(void);
long long tb_track_settle(void);
int tb_track_inside(void);

void tb_vadc_config(double noise_lsb, double outlier_rate, int outlier_lsb, double pair_fraction,
                    double missing_rate);
void tb_vadc_stuck(int samples);
void tb_vadc_drop(int strobes);
void tb_iadc_config(int phase, int period, int offset, double noise_lsb, double outlier_rate,
                    int outlier_lsb, int offset_code);
void tb_iadc_noise(int phase, double noise_lsb);
void tb_iadc_stuck(int phase, int samples);
void tb_iadc_drop(int phase, int strobes);
void tb_vinadc_config(double noise_lsb);
long long tb_adc_outliers(void);
void tb_iadc_pairs(int phase, double pair_fraction);
void tb_vadc_outlier_sizes(int min_lsb, int max_lsb);
void tb_vadc_inject(int offset_lsb, int samples);
void tb_iadc_inject(int phase, int offset_code, int samples);
void tb_vadc_print_outliers(int within);

void tb_drv_fault(int phase, int on);
int tb_drv_overlaps(void);
long long tb_drv_first_overlap(void);

#ifdef __cplusplus
}
#endif

/* RIG STATE */
static plant_t plant;
static adc_rng_t rng;
static adc_t vadc;
static adc_t iadc[PLANT_PHASES];
static adc_t vinadc;
static uint16_t history[RIG_INTERVAL];
static int vout_held;
static int iph_held[PLANT_PHASES];
static int vin_held;
static uint64_t clock_count;
static int fault_forced;
static int fault_overlap;
static int overlap_count;
static long long first_overlap = -1;

/* transient tracker */
static int track_on;
static double track_target;
static double track_band;
static double track_peak;
static uint64_t track_start;
static uint64_t track_last_out;
static int track_out;

void tb_rig_init(int seed) {
  plant_init(&plant);
  adc_rng_seed(&rng, (uint64_t)(uint32_t)seed);

  adc_init(&vadc, 0.5e-3, 0, 4095, RIG_INTERVAL, RIG_INTERVAL - 1);
  vadc.noise_lsb = 2.0;

  /* every phase gets its own period and offset, so the strobes drift against each other */
  for (int k = 0; k < PLANT_PHASES; k++) {
    int period = RIG_INTERVAL + (int)(adc_rng_uniform(&rng) * 3.0);
    int offset = (int)(adc_rng_uniform(&rng) * period);
    adc_init(&iadc[k], 0.09375, 427, 1023, period, offset);
    iadc[k].noise_lsb = 1.0;
  }

  adc_init(&vinadc, 4e-3, 0, 4095, RIG_VIN_PERIOD, RIG_VIN_PHASE);
  vinadc.noise_lsb = 1.0;

  memset(history, 0, sizeof(history));
  vout_held = 0;
  vin_held = 0;
  for (int k = 0; k < PLANT_PHASES; k++) iph_held[k] = 427;
  clock_count = 0;
  fault_forced = 0;
  fault_overlap = 0;
  overlap_count = 0;
  first_overlap = -1;
  track_on = 0;
}

/* TRANSIENT TRACKER */
static void track_update(void) {
  if (!track_on) return;
  double error = plant.vout_v - track_target;
  if (fabs(error) > fabs(track_peak)) track_peak = error;
  if (fabs(error) > track_band) {
    track_last_out = clock_count;
    track_out = 1;
  } else {
    track_out = 0;
  }
}

/* ONE CLOCK */
void tb_rig_clock(int pwmh, int pwml, int *vout_stb, int *vout_code, int *iph_stb, int *iph_code,
                  int *vin_stb, int *vin_code, int *drv_fault) {
  int slot = (int)(clock_count % RIG_INTERVAL);
  uint16_t high = (uint16_t)(pwmh & 0xff);
  uint16_t low = (uint16_t)(pwml & 0xff);

  /* driver: an overlap is flagged and blocked, a faulted driver holds both switches off */
  uint16_t overlap = high & low;
  if (overlap) {
    overlap_count++;
    if (first_overlap < 0) first_overlap = (long long)clock_count;
    fault_overlap |= overlap;
  }
  uint16_t off = overlap | (uint16_t)fault_forced | (uint16_t)fault_overlap;
  high &= (uint16_t)~off;
  low &= (uint16_t)~off;
  history[slot] = (uint16_t)(high | (low << PLANT_PHASES));

  /* plant and voltage sample at the interval end */
  int stepped = slot == RIG_INTERVAL - 1;
  *vout_stb = 0;
  if (stepped) {
    plant_step(&plant, history, RIG_INTERVAL);
    track_update();
    *vout_stb = adc_convert(&vadc, &rng, plant.vout_v, &vout_held);
  }
  *vout_code = vout_held;

  /* phase currents at their own instants */
  *iph_stb = 0;
  for (int k = 0; k < PLANT_PHASES; k++) {
    if (!adc_due(&iadc[k], clock_count)) continue;
    double amps = stepped ? plant.i_a[k] : plant_peek_current(&plant, k, history, slot + 1);
    if (adc_convert(&iadc[k], &rng, amps, &iph_held[k])) *iph_stb |= 1 << k;
  }
  for (int k = 0; k < PLANT_PHASES; k++) iph_code[k] = iph_held[k];

  *vin_stb = 0;
  if (adc_due(&vinadc, clock_count)) *vin_stb = adc_convert(&vinadc, &rng, plant.vin_v, &vin_held);
  *vin_code = vin_held;

  *drv_fault = (fault_forced | fault_overlap) & 0xff;
  clock_count++;
}

/* PLANT SETTINGS */
void tb_plant_phase(int phase, double l_nh, double dcr_mohm) {
  plant_set_phase(&plant, phase, l_nh * 1e-9, dcr_mohm * 1e-3);
}

void tb_plant_output(double c_uf, double esr_mohm) {
  plant_set_output(&plant, c_uf * 1e-6, esr_mohm * 1e-3);
}

void tb_plant_vin(double vin_v) { plant_set_vin(&plant, vin_v); }
void tb_plant_prebias(double vout_v) { plant_set_state(&plant, vout_v, 0.0); }
void tb_plant_state(double vout_v, double i_each_a) { plant_set_state(&plant, vout_v, i_each_a); }
void tb_load(double amps, double edge_ns) { plant_set_load(&plant, amps, edge_ns * 1e-9); }
void tb_load_resistor(double ohm) { plant_set_resistor(&plant, ohm); }

double tb_vout(void) { return plant.vout_v; }
double tb_iph(int phase) { return plant.i_a[phase]; }
double tb_iload(void) { return plant_load_current(&plant); }
long long tb_clock(void) { return (long long)clock_count; }

/* STATISTICS */
void tb_stats_clear(void) { plant_stats_clear(&plant); }
double tb_stats_vmin(void) { return plant.stat_vmin; }
double tb_stats_vmax(void) { return plant.stat_vmax; }

double tb_stats_vmean(void) {
  return plant.stat_ticks ? plant.stat_vsum / (double)plant.stat_ticks : 0.0;
}

double tb_stats_imean(int phase) {
  return plant.stat_ticks ? plant.stat_isum[phase] / (double)plant.stat_ticks : 0.0;
}

void tb_track_start(double target_v, double band_v) {
  track_on = 1;
  track_target = target_v;
  track_band = band_v;
  track_peak = 0.0;
  track_start = clock_count;
  track_last_out = clock_count;
  track_out = 0;
}

double tb_track_peak(void) { return track_peak; }

/* clocks from the start to the last sample outside the band */
long long tb_track_settle(void) { return (long long)(track_last_out - track_start); }
int tb_track_inside(void) { return !track_out; }

double tb_stats_imin(int phase) { return plant.stat_imin[phase]; }
double tb_stats_imax(int phase) { return plant.stat_imax[phase]; }

void tb_iph_span(int phase, double *imin, double *imax) {
  plant_span_take(&plant, phase, imin, imax);
}

/* Largest current a phase gains on its high side in one voltage-sample interval */
double tb_iph_sample_gain(void) {
  double gain = 0.0;
  for (int k = 0; k < PLANT_PHASES; k++) {
    double amps = (plant.vin_v - plant.vout_v) / plant.l_h[k] * RIG_INTERVAL * PLANT_TICK_S;
    if (amps > gain) gain = amps;
  }
  return gain;
}

/* CONVERTER SETTINGS */
void tb_vadc_config(double noise_lsb, double outlier_rate, int outlier_lsb, double pair_fraction,
                    double missing_rate) {
  vadc.noise_lsb = noise_lsb;
  vadc.outlier_rate = outlier_rate;
  vadc.outlier_lsb = outlier_lsb;
  vadc.pair_fraction = pair_fraction;
  vadc.missing_rate = missing_rate;
}

void tb_vadc_stuck(int samples) { vadc.stuck_left = samples; }
void tb_vadc_drop(int strobes) { vadc.missing_left = strobes; }

void tb_iadc_config(int phase, int period, int offset, double noise_lsb, double outlier_rate,
                    int outlier_lsb, int offset_code) {
  adc_t *adc = &iadc[phase];
  if (period < RIG_INTERVAL) {
    fprintf(stderr, "tb_iadc_config: period %d below %d clocks\n", period, RIG_INTERVAL);
    period = RIG_INTERVAL;
  }
  adc->period = period;
  adc->phase = offset % period;
  adc->noise_lsb = noise_lsb;
  adc->outlier_rate = outlier_rate;
  adc->outlier_lsb = outlier_lsb;
  adc->offset_code = offset_code;
}

void tb_iadc_noise(int phase, double noise_lsb) { iadc[phase].noise_lsb = noise_lsb; }
void tb_iadc_stuck(int phase, int samples) { iadc[phase].stuck_left = samples; }
void tb_iadc_drop(int phase, int strobes) { iadc[phase].missing_left = strobes; }
void tb_vinadc_config(double noise_lsb) { vinadc.noise_lsb = noise_lsb; }

long long tb_adc_outliers(void) {
  uint64_t count = vadc.outliers + vinadc.outliers;
  for (int k = 0; k < PLANT_PHASES; k++) count += iadc[k].outliers;
  return (long long)count;
}

/* DRIVERS */
void tb_drv_fault(int phase, int on) {
  if (on)
    fault_forced |= 1 << phase;
  else
    fault_forced &= ~(1 << phase);
  if (!on) fault_overlap &= ~(1 << phase);
}

int tb_drv_overlaps(void) { return overlap_count; }
long long tb_drv_first_overlap(void) { return first_overlap; }

/* OUTLIER PAIRS ON A CURRENT CHANNEL */
void tb_iadc_pairs(int phase, double pair_fraction) { iadc[phase].pair_fraction = pair_fraction; }

/* SIZES AND PLACED OUTLIERS */
void tb_vadc_outlier_sizes(int min_lsb, int max_lsb) {
  vadc.outlier_lsb = min_lsb;
  vadc.outlier_lsb_max = max_lsb;
}

void tb_vadc_inject(int offset_lsb, int samples) {
  vadc.inject_offset = offset_lsb;
  vadc.inject_left = samples;
}

void tb_iadc_inject(int phase, int offset_code, int samples) {
  iadc[phase].inject_offset = offset_code;
  iadc[phase].inject_left = samples;
}

void tb_vadc_print_outliers(int within) { adc_print_recent(&vadc, "voltage", (uint64_t)within); }
