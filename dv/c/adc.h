#ifndef ADC_H
#define ADC_H

#include <stdint.h>

/* RANDOM SOURCE */
typedef struct {
  uint64_t state;
  int has_spare;
  double spare;
} adc_rng_t;

void adc_rng_seed(adc_rng_t *rng, uint64_t seed);
double adc_rng_uniform(adc_rng_t *rng);
double adc_rng_gauss(adc_rng_t *rng);

/* CONVERTER */
#define ADC_RECENT 16

typedef struct {
  /* transfer: code = round(value / lsb) + zero_code + offset_code, clamped to 0..code_max */
  double lsb;
  int zero_code;
  int code_max;
  int offset_code;

  /* strobe schedule in clocks */
  int period;
  int phase;

  /* impairments */
  double noise_lsb;      /* rms */
  double outlier_rate;   /* per sample */
  int outlier_lsb;
  int outlier_lsb_max;   /* sizes drawn from outlier_lsb to this, 0 for one size */
  double pair_fraction;  /* share of outliers that repeat on the next sample */
  double missing_rate;   /* per strobe */
  int missing_left;      /* next strobes dropped */
  int stuck_left;        /* samples frozen at the last code, -1 until cleared */
  int inject_left;       /* next samples moved by inject_offset */
  int inject_offset;

  /* state */
  int last_code;
  int pair_left;
  int pair_offset;

  /* counts */
  uint64_t samples;
  uint64_t outliers;
  uint64_t dropped;
  uint64_t injected;

  /* latest random outliers, by sample number */
  uint64_t recent_sample[ADC_RECENT];
  int recent_offset[ADC_RECENT];
  unsigned recent_next;
} adc_t;

void adc_init(adc_t *adc, double lsb, int zero_code, int code_max, int period, int phase);
int adc_due(const adc_t *adc, uint64_t clock);
int adc_ideal_code(const adc_t *adc, double value);
int adc_convert(adc_t *adc, adc_rng_t *rng, double value, int *code);
void adc_print_recent(const adc_t *adc, const char *name, uint64_t within);

#endif
