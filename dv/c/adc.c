#include "adc.h"

#include <math.h>
#include <stdio.h>
#include <string.h>

#define ADC_PI 3.14159265358979323846

/* RANDOM SOURCE */
static uint64_t splitmix64(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

void adc_rng_seed(adc_rng_t *rng, uint64_t seed) {
  rng->state = seed * 0x2545F4914F6CDD1Dull + 1;
  rng->has_spare = 0;
  rng->spare = 0.0;
}

double adc_rng_uniform(adc_rng_t *rng) {
  return (double)(splitmix64(&rng->state) >> 11) * (1.0 / 9007199254740992.0);
}

double adc_rng_gauss(adc_rng_t *rng) {
  if (rng->has_spare) {
    rng->has_spare = 0;
    return rng->spare;
  }
  double u1 = adc_rng_uniform(rng);
  double u2 = adc_rng_uniform(rng);
  if (u1 < 1e-300) u1 = 1e-300;
  double radius = sqrt(-2.0 * log(u1));
  rng->spare = radius * sin(2.0 * ADC_PI * u2);
  rng->has_spare = 1;
  return radius * cos(2.0 * ADC_PI * u2);
}

/* CONVERTER */
void adc_init(adc_t *adc, double lsb, int zero_code, int code_max, int period, int phase) {
  memset(adc, 0, sizeof(*adc));
  adc->lsb = lsb;
  adc->zero_code = zero_code;
  adc->code_max = code_max;
  adc->period = period;
  adc->phase = phase;
  adc->last_code = zero_code;
}

int adc_due(const adc_t *adc, uint64_t clock) {
  return (clock % (uint64_t)adc->period) == (uint64_t)adc->phase;
}

static int clamp_code(const adc_t *adc, long code) {
  if (code < 0) return 0;
  if (code > adc->code_max) return adc->code_max;
  return (int)code;
}

int adc_ideal_code(const adc_t *adc, double value) {
  return clamp_code(adc, lround(value / adc->lsb) + adc->zero_code + adc->offset_code);
}

/* Sizes are drawn evenly on a log scale, so each decade from a few LSB to
   full scale gets about the same share of the outliers. */
static int outlier_size(const adc_t *adc, adc_rng_t *rng) {
  if (adc->outlier_lsb_max <= adc->outlier_lsb || adc->outlier_lsb < 1) return adc->outlier_lsb;
  double low = log((double)adc->outlier_lsb);
  double high = log((double)adc->outlier_lsb_max + 1.0);
  int size = (int)floor(exp(low + (high - low) * adc_rng_uniform(rng)));
  return size > adc->outlier_lsb_max ? adc->outlier_lsb_max : size;
}

static void note_outlier(adc_t *adc, int offset) {
  unsigned slot = adc->recent_next % ADC_RECENT;
  adc->recent_sample[slot] = adc->samples;
  adc->recent_offset[slot] = offset;
  adc->recent_next++;
}

void adc_print_recent(const adc_t *adc, const char *name, uint64_t within) {
  unsigned count = adc->recent_next < ADC_RECENT ? adc->recent_next : ADC_RECENT;
  for (unsigned i = 0; i < count; i++) {
    unsigned slot = (adc->recent_next - count + i) % ADC_RECENT;
    uint64_t age = adc->samples - adc->recent_sample[slot];
    if (age <= within)
      printf("  %s outlier %+d LSB, %llu samples before the latest\n", name,
             adc->recent_offset[slot], (unsigned long long)age);
  }
  fflush(stdout);
}

/* Returns 0 when the strobe is dropped. A stuck converter still strobes. */
int adc_convert(adc_t *adc, adc_rng_t *rng, double value, int *code) {
  if (adc->missing_left > 0) {
    adc->missing_left--;
    adc->dropped++;
    return 0;
  }
  if (adc->missing_rate > 0.0 && adc_rng_uniform(rng) < adc->missing_rate) {
    adc->dropped++;
    return 0;
  }

  adc->samples++;
  if (adc->stuck_left != 0) {
    if (adc->stuck_left > 0) adc->stuck_left--;
    *code = adc->last_code;
    return 1;
  }

  double noisy = value / adc->lsb;
  if (adc->noise_lsb > 0.0) noisy += adc->noise_lsb * adc_rng_gauss(rng);

  /* outliers placed by a test */
  if (adc->inject_left > 0) {
    adc->inject_left--;
    noisy += adc->inject_offset;
    adc->injected++;
    *code = clamp_code(adc, lround(noisy) + adc->zero_code + adc->offset_code);
    adc->last_code = *code;
    return 1;
  }

  /* outliers, single or in pairs of about the same size */
  if (adc->pair_left > 0) {
    adc->pair_left--;
    noisy += adc->pair_offset;
    adc->outliers++;
    note_outlier(adc, adc->pair_offset);
  } else if (adc->outlier_rate > 0.0 && adc_rng_uniform(rng) < adc->outlier_rate) {
    int sign = adc_rng_uniform(rng) < 0.5 ? -1 : 1;
    adc->pair_offset = sign * outlier_size(adc, rng);
    adc->pair_left = adc_rng_uniform(rng) < adc->pair_fraction ? 1 : 0;
    noisy += adc->pair_offset;
    adc->outliers++;
    note_outlier(adc, adc->pair_offset);
  }

  *code = clamp_code(adc, lround(noisy) + adc->zero_code + adc->offset_code);
  adc->last_code = *code;
  return 1;
}
