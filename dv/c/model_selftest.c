#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "model_comp.h"
#include "model_ctrl.h"

#ifdef __cplusplus
extern "C" {
#endif
int model_selftest_run(void);
#ifdef __cplusplus
}
#endif

static int failures;

#define EXPECT_EQ(what, seen, expected)                                      \
  do {                                                                       \
    long long seen_value = (long long)(seen);                                \
    long long expected_value = (long long)(expected);                        \
    if (seen_value != expected_value) {                                      \
      printf("model self-test: %s: expected %lld, seen %lld\n", what,       \
             expected_value, seen_value);                                    \
      failures++;                                                            \
    }                                                                        \
  } while (0)

static void load(model_comp_t *comp, int bank, const int32_t *coef) {
  int i;
  for (i = 0; i < MODEL_COMP_COEFS; i++) model_comp_set_coef(comp, bank, i, coef[i]);
}

/* COMPENSATOR */
static void test_gain(void) {
  model_comp_t comp;
  const int32_t coef[MODEL_COMP_COEFS] = {1 << 16, 0, 0, 0, 0, 0, 0};
  model_comp_init(&comp);
  model_comp_config(&comp, 0, 0, 0xFFFF);
  load(&comp, 0, coef);
  EXPECT_EQ("proportional duty", model_comp_update(&comp, 1990, 2000, 0), 10 << 10);
  EXPECT_EQ("proportional not saturated", comp.saturated, 0);
  EXPECT_EQ("negative error clamps at DUTY_MIN",
            model_comp_update(&comp, 2010, 2000, 0), 0);
  EXPECT_EQ("negative error saturates", comp.saturated, 1);
}

static void test_average(void) {
  model_comp_t comp;
  const int32_t coef[MODEL_COMP_COEFS] = {1 << 16, 0, 0, 0, 0, 0, 0};
  model_comp_init(&comp);
  model_comp_config(&comp, 2, 0, 0xFFFF);
  load(&comp, 0, coef);
  EXPECT_EQ("sample 1 opens", model_comp_sample(&comp, 1990, 1, 2000, 0), 0);
  EXPECT_EQ("suspect skipped", model_comp_sample(&comp, 100, 0, 2000, 0), 0);
  EXPECT_EQ("sample 2", model_comp_sample(&comp, 1991, 1, 2000, 0), 0);
  EXPECT_EQ("sample 3", model_comp_sample(&comp, 1992, 1, 2000, 0), 0);
  EXPECT_EQ("sample 4 closes", model_comp_sample(&comp, 1993, 1, 2000, 0), 1);

  /* 7966 >> 2 = 1991, so e = 9 */
  EXPECT_EQ("average of four", comp.duty, 9 << 10);
  EXPECT_EQ("period reopened", comp.count, 0);
}

static void test_antiwindup(void) {
  model_comp_t comp;
  const int32_t coef[MODEL_COMP_COEFS] = {1 << 14, 0, 0, 0, -(1 << 20), 0, 0};
  int n;
  uint32_t duty;
  model_comp_init(&comp);
  model_comp_config(&comp, 0, 0x1000, 0x9000);
  load(&comp, 0, coef);
  model_comp_preset(&comp, 0x4000);
  for (n = 0; n < 200; n++) duty = model_comp_update(&comp, 1900, 2000, 0);
  EXPECT_EQ("integrator stops at DUTY_MAX", duty, 0x9000);

  /* history holds DUTY_MAX, so the first negative error acts at once */
  duty = model_comp_update(&comp, 2010, 2000, 0);
  EXPECT_EQ("recovery after saturation", duty, 0x9000 - ((10 << 14) >> 6));
  for (n = 0; n < 400; n++) duty = model_comp_update(&comp, 2100, 2000, 0);
  EXPECT_EQ("integrator stops at DUTY_MIN", duty, 0x1000);
}

static void test_preset_and_swap(void) {
  model_comp_t comp;
  const int32_t slow[MODEL_COMP_COEFS] = {1 << 12, 0, 0, 0, -(1 << 20), 0, 0};
  const int32_t fast[MODEL_COMP_COEFS] = {1 << 14, 0, 0, 0, -(1 << 20), 0, 0};
  uint32_t duty;
  model_comp_init(&comp);
  model_comp_config(&comp, 0, 0, 0xFFFF);
  load(&comp, 0, slow);
  load(&comp, 1, fast);
  model_comp_preset(&comp, 0x3000);
  EXPECT_EQ("preset duty", comp.duty, 0x3000);
  EXPECT_EQ("zero error holds the preset", model_comp_update(&comp, 2000, 2000, 0),
            0x3000);
  duty = model_comp_update(&comp, 1999, 2000, 0);
  EXPECT_EQ("bank 0 step", duty, 0x3000 + ((1 << 12) >> 6));
  EXPECT_EQ("swap keeps history", model_comp_update(&comp, 1999, 2000, 1),
            duty + ((1 << 14) >> 6));
  EXPECT_EQ("bank reported", comp.bank, 1);

  model_comp_sample(&comp, 1990, 1, 2000, 1);
  model_comp_preset(&comp, 0x2000);
  EXPECT_EQ("preset drops the open period", comp.count, 0);
}

/* Output floor is the only difference against a double filter with the same
   quantized coefficients, so the deviation is bounded by the noise gain. */
static void test_against_double(void) {
  model_comp_t comp;
  const double pole[3] = {0.5, 0.3, -0.2};
  double a[4] = {1.0, 0.0, 0.0, 0.0};
  double bq[4];
  double x[4] = {0}, y[4] = {0};
  int32_t coef[MODEL_COMP_COEFS];
  double worst = 0.0;
  int i, n;

  a[1] = -(pole[0] + pole[1] + pole[2]);
  a[2] = pole[0] * pole[1] + pole[0] * pole[2] + pole[1] * pole[2];
  a[3] = -pole[0] * pole[1] * pole[2];
  coef[0] = 40000;
  coef[1] = -30000;
  coef[2] = 12000;
  coef[3] = -1000;
  for (i = 1; i <= 3; i++) coef[3 + i] = (int32_t)lround(a[i] * (1 << 20));
  for (i = 0; i < 4; i++) bq[i] = coef[i];
  for (i = 1; i <= 3; i++) a[i] = coef[3 + i] / (double)(1 << 20);

  model_comp_init(&comp);
  model_comp_config(&comp, 0, 0, 0xFFFF);
  load(&comp, 0, coef);
  model_comp_preset(&comp, 0x8000);
  for (i = 0; i < 4; i++) y[i] = 0x8000 << MODEL_COMP_DUTY_SHIFT;

  srand(7);
  for (n = 0; n < 5000; n++) {
    int error = 30 + (int)(10.0 * sin(n * 0.05)) + rand() % 5 - 2;
    double acc;
    memmove(&x[1], &x[0], 3 * sizeof(double));
    x[0] = error;
    acc = 0.0;
    for (i = 0; i < 4; i++) acc += bq[i] * x[i];
    for (i = 1; i <= 3; i++) acc -= a[i] * y[i - 1];
    memmove(&y[1], &y[0], 2 * sizeof(double));
    y[0] = acc;
    model_comp_update(&comp, (uint32_t)(2000 - error), 2000, 0);
    if (fabs(comp.out[0] - y[0]) > worst) worst = fabs(comp.out[0] - y[0]);
  }
  if (worst > 8.0) {
    printf("model self-test: double filter differs by %.2f history LSB\n", worst);
    failures++;
  }
}

/* MODULATOR */
static void test_ontime_and_dither(void) {
  model_dither_t dither;
  uint32_t ontime = model_ontime(0x8000, 333);
  uint32_t total = 0;
  int n;
  EXPECT_EQ("half duty of 333 ticks", ontime, 2664);
  EXPECT_EQ("full period", model_ontime(0xFFFF, 667), (0xFFFFu * 667u) >> 12);

  model_dither_reset(&dither);
  ontime = (100u << 4) | 5u;
  for (n = 0; n < 16; n++) total += model_dither_step(&dither, ontime, 1);
  EXPECT_EQ("dither mean over 16 cycles", total, 1600 + 5);
  EXPECT_EQ("dither off truncates", model_dither_step(&dither, ontime, 0), 100);
  EXPECT_EQ("dither off clears", dither.residue, 0);

  EXPECT_EQ("pin width after the dead time", model_high_width(100, 4, 10), 96);
  EXPECT_EQ("pin width stretched to min on", model_high_width(12, 4, 10), 10);
  EXPECT_EQ("no pulse inside the dead time", model_high_width(4, 4, 10), 0);
  EXPECT_EQ("dead time 0 acts as 1", model_high_width(50, 0, 0), 49);
}

/* REFERENCE AND COMMIT */
static void test_slew_and_commit(void) {
  model_commit_t commit;
  EXPECT_EQ("reset slew increment", model_slew_step(1000), 100664);
  EXPECT_EQ("largest slew increment", model_slew_step(65535), 6597019);
  EXPECT_EQ("0 to 1000 mV at the reset slew", model_ramp_steps(0, 2000, 1000), 333332);
  EXPECT_EQ("0 to 1000 mV at 30 mV/us", model_ramp_steps(0, 2000, 30000), 11112);
  EXPECT_EQ("0 to 1000 mV at the largest slew", model_ramp_steps(2000, 0, 65535), 5087);
  EXPECT_EQ("zero distance", model_ramp_steps(1500, 1500, 1000), 1);
  EXPECT_EQ("zero slew jumps", model_ramp_steps(0, 2000, 0), 1);
  EXPECT_EQ("preset duty at 600 mV, 12 V", model_preset_duty(1200, model_inv_vin(12000)), 3276);

  model_commit_reset(&commit);
  EXPECT_EQ("disabled request", model_commit_clock(&commit, 1, 0, 0, 0), 0);
  EXPECT_EQ("disabled commit next clock", model_commit_clock(&commit, 0, 0, 0, 0), 1);

  EXPECT_EQ("enabled request", model_commit_clock(&commit, 1, 1, 1, 0), 0);
  EXPECT_EQ("waits for a wrap", model_commit_clock(&commit, 0, 1, 0, 0), 0);
  EXPECT_EQ("not inside an event", model_commit_clock(&commit, 0, 1, 1, 1), 0);
  EXPECT_EQ("at the wrap", model_commit_clock(&commit, 0, 1, 1, 0), 1);
  EXPECT_EQ("only once", model_commit_clock(&commit, 0, 1, 1, 0), 0);
}

/* PROTECTION */
static void test_protection(void) {
  model_bound_t bound;
  model_retry_t retry;
  int n, latched = 0;
  bound = model_kill_bound(MODEL_FAULT_OC, 10, 8);
  EXPECT_EQ("OC all gates", bound.all, 13);
  bound = model_kill_bound(MODEL_FAULT_OV, 10, 8);
  EXPECT_EQ("OV all gates", bound.all, 21);
  EXPECT_EQ("OV kill", bound.kill, 11);
  bound = model_kill_bound(MODEL_FAULT_SENSOR, 10, 8);
  EXPECT_EQ("sensor all gates", bound.all, 11);
  bound = model_kill_bound(MODEL_FAULT_DRIVER, 0, 8);
  EXPECT_EQ("driver with min on 0", bound.all, 4);
  EXPECT_EQ("hiccup reset length", model_hiccup_clocks(100), 102400);
  EXPECT_EQ("hiccup 0", model_hiccup_clocks(0), 1);

  model_retry_reset(&retry);
  for (n = 0; n < 4 && !latched; n++) latched = model_retry_fault(&retry, 0, 3);
  EXPECT_EQ("three hiccups then a latch", n, 4);
  model_retry_reset(&retry);
  EXPECT_EQ("latch class", model_retry_fault(&retry, 1, 3), 1);
  model_retry_reset(&retry);
  EXPECT_EQ("no retries latches at once", model_retry_fault(&retry, 0, 0), 1);
}

int model_selftest_run(void) {
  failures = 0;
  test_gain();
  test_average();
  test_antiwindup();
  test_preset_and_swap();
  test_against_double();
  test_ontime_and_dither();
  test_slew_and_commit();
  test_protection();
  return failures;
}

#ifdef MODEL_SELFTEST_MAIN
int main(void) {
  int count = model_selftest_run();
  if (count) {
    printf("FAIL model_selftest: %d checks\n", count);
    return 1;
  }
  printf("PASS model_selftest\n");
  return 0;
}
#endif
