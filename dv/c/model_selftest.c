#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "model_cbs.h"
#include "model_comp.h"
#include "model_ctrl.h"
#include "model_event.h"
#include "plant.h"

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

/* The limiter holds the code of the last valid beat: an outlier pair moves it
   by the step per sample, and it walks back the same way. */
static void test_step_limit(void) {
  model_comp_t comp;
  const int32_t coef[MODEL_COMP_COEFS] = {1 << 16, 0, 0, 0, 0, 0, 0};
  model_comp_init(&comp);
  model_comp_config(&comp, 0, 0, 0xFFFF);
  model_comp_step_limit(&comp, 8);
  load(&comp, 0, coef);
  model_comp_sample(&comp, 2000, 1, 2000, 0);
  EXPECT_EQ("first valid beat taken whole", comp.held, 2000);
  model_comp_sample(&comp, 1000, 1, 2000, 0);
  EXPECT_EQ("limited code", comp.held, 1992);
  EXPECT_EQ("limited duty", comp.duty, 8 << 10);
  model_comp_sample(&comp, 1000, 1, 2000, 0);
  EXPECT_EQ("second limited code", comp.held, 1984);
  model_comp_sample(&comp, 100, 0, 2000, 0);
  EXPECT_EQ("suspect leaves the limit alone", comp.held, 1984);
  model_comp_sample(&comp, 2003, 1, 2000, 0);
  EXPECT_EQ("walks back by the step", comp.held, 1992);
  model_comp_sample(&comp, 1995, 1, 2000, 0);
  EXPECT_EQ("inside the step", comp.held, 1995);
  model_comp_step_limit(&comp, 0);
  model_comp_sample(&comp, 1500, 1, 2000, 0);
  EXPECT_EQ("zero is no limit", comp.held, 1500);
  model_comp_step_limit(&comp, 8);
  model_comp_preset(&comp, 0x4000);
  EXPECT_EQ("preset leaves the limit alone", comp.held, 1500);
  EXPECT_EQ("stopped loop takes the code whole", model_comp_limit(&comp, 100, 0), 100);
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


/* CHARGE BALANCE */
static model_cbs_plant_t default_plant(void) {
  model_cbs_plant_t plant;
  plant.phases = 8;
  plant.l_h = 120e-9;
  plant.c_f = 1000e-6;
  plant.esr_ohm = 0.3e-3;
  plant.vin_v = 12.0;
  plant.vref_v = 1.0;
  plant.i_max_a = 1e3;
  plant.i_min_a = -1e3;
  plant.t_on_max_s = 8191 * PLANT_TICK_S;
  plant.t_off_max_s = 8191 * PLANT_TICK_S;
  plant.t_hold_max_s = 8191 * PLANT_TICK_S;
  return plant;
}

#define BRUTE_DT (PLANT_TICK_S / 10.0)

/* Charge left when the current is back at the load, for a first interval of
   first_s (or, limited, a hold of hold_s at the window edge). The deficits
   are integrated in small steps with the ramps of the solver's plant. */
static double brute_end_charge(double m1, double m2, double delta, double charge, int high_first,
                               double first_s, int limited, double head, double hold_s,
                               double *ramp_s, double *second_s, double *extreme) {
  double up = high_first ? -m1 : m2;  /* slope of the deficit in the first interval */
  double down = high_first ? m2 : -m1;
  double t;
  *extreme = delta;
  if (limited) {
    double edge = high_first ? -head : head;
    *ramp_s = 0.0;
    while (high_first ? delta > edge : delta < edge) {
      double step = BRUTE_DT;
      if (fabs(edge - delta) < fabs(up) * step) step = fabs(edge - delta) / fabs(up);
      charge += (delta + up * step / 2.0) * step;
      delta += up * step;
      *ramp_s += step;
    }
    *extreme = delta;
    charge += delta * hold_s;
  } else {
    for (t = 0.0; t < first_s; t += BRUTE_DT) {
      double step = first_s - t < BRUTE_DT ? first_s - t : BRUTE_DT;
      charge += (delta + up * step / 2.0) * step;
      delta += up * step;
    }
    *extreme = delta;
  }
  *second_s = 0.0;
  while (high_first ? delta < 0.0 : delta > 0.0) {
    double step = BRUTE_DT;
    if (fabs(delta) < fabs(down) * step) step = fabs(delta) / fabs(down);
    charge += (delta + down * step / 2.0) * step;
    delta += down * step;
    *second_s += step;
  }
  return charge;
}

/* Projection, then the instants by bisection on the free interval. */
static void check_brute(const char *what, const model_cbs_plant_t *plant,
                        const model_cbs_state_t *state, int high_first, int limited) {
  model_cbs_solution_t sol;
  model_cbs_detail_t detail;
  double m1 = model_cbs_m1(plant), m2 = model_cbs_m2(plant);
  double delta = state->iload_a - state->isum_a;
  double charge = plant->c_f * (plant->vref_v - state->v - plant->esr_ohm * delta);
  double lo = 0.0, hi = 1e-4, ramp = 0.0, second = 0.0, extreme = 0.0, head, t;
  double first, hold = 0.0, sign;
  int n;

  model_cbs_solve_ex(plant, state, NULL, &sol, &detail);
  if (sol.high_first != high_first || sol.limited != limited) {
    printf("model self-test: %s: high first %d limited %d, expected %d and %d\n", what,
           sol.high_first, sol.limited, high_first, limited);
    failures++;
  }
  for (t = 0.0; t < state->tau_s; t += BRUTE_DT) {
    double step = state->tau_s - t < BRUTE_DT ? state->tau_s - t : BRUTE_DT;
    charge += (delta - state->slope_a_s * step / 2.0) * step;
    delta -= state->slope_a_s * step;
  }
  head = sol.high_first ? plant->phases * plant->i_max_a - state->iload_a
                        : state->iload_a - plant->phases * plant->i_min_a;
  sign = sol.high_first ? 1.0 : -1.0;
  for (n = 0; n < 60; n++) {
    double mid = (lo + hi) / 2.0;
    double left = brute_end_charge(m1, m2, delta, charge, sol.high_first, mid, sol.limited, head,
                                   mid, &ramp, &second, &extreme);
    if (sign * left > 0.0) lo = mid;
    else hi = mid;
  }
  brute_end_charge(m1, m2, delta, charge, sol.high_first, lo, sol.limited, head, lo, &ramp,
                   &second, &extreme);
  if (sol.limited) {
    hold = lo;
    first = ramp;
  } else {
    first = lo;
  }
  {
    double model_first = sol.high_first ? detail.t_on_raw_s : detail.t_off_raw_s;
    double model_second = sol.high_first ? detail.t_off_raw_s : detail.t_on_raw_s;
    double tol = 2e-3;
    if (fabs(first - model_first) > tol * model_first + 2 * BRUTE_DT ||
        fabs(second - model_second) > tol * model_second + 2 * BRUTE_DT ||
        fabs(hold - detail.t_hold_raw_s) > tol * detail.t_hold_raw_s + 4 * BRUTE_DT) {
      printf("model self-test: %s: brute %.2f/%.2f/%.2f ticks, model %.2f/%.2f/%.2f\n", what,
             first / PLANT_TICK_S, hold / PLANT_TICK_S, second / PLANT_TICK_S,
             model_first / PLANT_TICK_S, detail.t_hold_raw_s / PLANT_TICK_S,
             model_second / PLANT_TICK_S);
      failures++;
    }
  }
  if (sol.limited && fabs(extreme) > head * (1.0 + 1e-9)) {
    printf("model self-test: %s: current %.2f A past the window\n", what, fabs(extreme) - head);
    failures++;
  }
}

static void test_cbs_sides(void) {
  model_cbs_plant_t plant = default_plant();
  model_cbs_state_t state;
  double tick = PLANT_TICK_S;

  /* step up, high side first, projected over a free interval */
  state.v = 0.985;
  state.isum_a = 20.0;
  state.iload_a = 120.0;
  state.tau_s = 39 * tick;
  state.slope_a_s = 0.0;
  check_brute("step up", &plant, &state, 1, 0);

  /* release from a running low side */
  state.v = 1.012;
  state.isum_a = 150.0;
  state.iload_a = 10.0;
  state.slope_a_s = -model_cbs_m2(&plant);
  check_brute("release", &plant, &state, 0, 0);

  /* current above the load with the charge still short */
  state.v = 0.90;
  state.isum_a = 80.0;
  state.iload_a = 60.0;
  state.slope_a_s = model_cbs_m1(&plant);
  check_brute("high first, current above the load", &plant, &state, 1, 0);

  /* current below the load with the output high */
  state.v = 1.03;
  state.isum_a = 40.0;
  state.iload_a = 60.0;
  state.slope_a_s = 0.0;
  check_brute("low first, current below the load", &plant, &state, 0, 0);

  /* a high side that reaches the load at the takeover, so the charge left
     comes from the projection alone */
  state.tau_s = 100 * tick;
  state.slope_a_s = model_cbs_m1(&plant);
  state.iload_a = 250.0;
  state.isum_a = state.iload_a - state.slope_a_s * state.tau_s;
  state.v = 1.0 - plant.esr_ohm * (state.iload_a - state.isum_a);
  check_brute("projection over a high side", &plant, &state, 1, 0);
  state.tau_s = 39 * tick;

  /* limited both ways */
  plant.i_max_a = 20.0;
  plant.i_min_a = -15.0;
  state.v = 0.95;
  state.isum_a = 10.0;
  state.iload_a = 150.0;
  state.slope_a_s = 0.0;
  check_brute("limited step up", &plant, &state, 1, 1);
  state.v = 1.005;
  state.isum_a = 150.0;
  state.iload_a = 0.0;
  check_brute("limited release", &plant, &state, 0, 1);

  /* 1 phase at 5 V to 1.5 V, 240 nH, 2000 uF */
  plant = default_plant();
  plant.phases = 1;
  plant.vin_v = 5.0;
  plant.vref_v = 1.5;
  plant.l_h = 240e-9;
  plant.c_f = 2000e-6;
  state.v = 1.49;
  state.isum_a = 2.0;
  state.iload_a = 25.0;
  state.tau_s = 80 * tick;
  state.slope_a_s = 0.0;
  check_brute("one phase step up", &plant, &state, 1, 0);
}

static void test_cbs_rules(void) {
  model_cbs_plant_t plant = default_plant();
  model_cbs_state_t state;
  model_cbs_solution_t sol;
  model_cbs_options_t options;
  model_cbs_detail_t detail;
  double tick = PLANT_TICK_S;
  double m1 = model_cbs_m1(&plant), m2 = model_cbs_m2(&plant);

  /* on the curve from the high side: no low-side time */
  state.iload_a = 100.0;
  state.isum_a = 60.0;
  state.v = 1.0 - plant.esr_ohm * 40.0 + (40.0 * 40.0 / (2.0 * m1)) / plant.c_f;
  state.tau_s = 0.0;
  state.slope_a_s = 0.0;
  model_cbs_solve(&plant, &state, &sol);
  EXPECT_EQ("on the curve, high first", sol.high_first, 1);
  EXPECT_EQ("on the curve, t_on is the ramp", lround(sol.t_on_s / tick), lround(40.0 / m1 / tick));
  EXPECT_EQ("on the curve, no t_off", lround(sol.t_off_s / tick), 0);

  /* cut at a maximum */
  plant.t_off_max_s = 50 * tick;
  state.v = 1.02;
  state.isum_a = 150.0;
  state.iload_a = 0.0;
  model_cbs_solve(&plant, &state, &sol);
  EXPECT_EQ("release is low first", sol.high_first, 0);
  EXPECT_EQ("t_off at its maximum", lround(sol.t_off_s / tick), 50);
  EXPECT_EQ("cut", sol.cut, 1);
  plant = default_plant();

  /* load alone outside the window */
  plant.i_max_a = 10.0;
  state.v = 0.97;
  state.isum_a = 40.0;
  state.iload_a = 100.0;
  model_cbs_solve(&plant, &state, &sol);
  EXPECT_EQ("load past the window is limited", sol.limited, 1);
  EXPECT_EQ("load past the window is cut", sol.cut, 1);
  EXPECT_EQ("load past the window holds the maximum", lround(sol.t_hold_s / tick), 8191);
  plant = default_plant();

  /* minimum on-time in the second interval, low side first */
  model_cbs_options_init(&options);
  options.second_half = 1;
  options.min_on_s = 10 * tick;
  state.isum_a = 60.0;
  state.iload_a = 60.0;
  state.v = 1.0 + 1.2e-3;
  model_cbs_solve_ex(&plant, &state, &options, &sol, &detail);
  EXPECT_EQ("small release is low first", sol.high_first, 0);
  EXPECT_EQ("short t_on raised to the minimum", detail.rounded, 1);
  EXPECT_EQ("raised t_on", lround(sol.t_on_s / tick), 10);
  EXPECT_EQ("t_off from the raised t_on", lround(sol.t_off_s / tick),
            lround((m1 * 10 * tick - 0.0) / m2 / tick));
  state.v = 1.0 + 0.3e-3;
  model_cbs_solve_ex(&plant, &state, &options, &sol, &detail);
  EXPECT_EQ("tiny t_on dropped", detail.rounded, 0);
  EXPECT_EQ("dropped t_on", lround(sol.t_on_s / tick), 0);
  EXPECT_EQ("no t_off with the current at the load", lround(sol.t_off_s / tick), 0);
  options.second_half = 0;
  model_cbs_solve_ex(&plant, &state, &options, &sol, &detail);
  EXPECT_EQ("first half keeps a short t_on", detail.rounded, -1);
  EXPECT_EQ("short t_on kept", sol.t_on_s > 0.0, 1);
}

static void check_ideal(const char *what, const model_cbs_plant_t *plant, double i_from,
                        double i_to, double end_tol_v) {
  model_ideal_t ideal;
  int status = model_ideal_step(plant, 0.2e-3, i_from, i_to, 0.0, 39 * PLANT_TICK_S + 100e-9,
                                0.01 * plant->vref_v, &ideal);
  printf("model self-test: %s: peak %.2f mV, settle %.2f us, on/hold/off %.0f/%.0f/%.0f ticks, "
         "end %.3f mV, phase current %.1f to %.1f A\n",
         what, ideal.peak_v * 1e3, ideal.settle_s * 1e6, ideal.t_on_s / PLANT_TICK_S,
         ideal.t_hold_s / PLANT_TICK_S, ideal.t_off_s / PLANT_TICK_S, ideal.end_dev_v * 1e3,
         ideal.iph_min_a, ideal.iph_max_a);
  EXPECT_EQ(what, status, 0);
  if (end_tol_v > 0.0 && fabs(ideal.end_dev_v) > end_tol_v) {
    printf("model self-test: %s: charge balance leaves %.3f mV\n", what, ideal.end_dev_v * 1e3);
    failures++;
  }
  if (ideal.iph_max_a > plant->i_max_a + 1e-9 || ideal.iph_min_a < plant->i_min_a - 1e-9) {
    printf("model self-test: %s: window left\n", what);
    failures++;
  }
}

static void test_ideal(void) {
  model_cbs_plant_t plant = default_plant();
  model_ideal_t ideal;
  check_ideal("ideal 100 A step up", &plant, 0.0, 100.0, 0.2e-3);
  check_ideal("ideal 100 A release", &plant, 100.0, 0.0, 0.2e-3);
  check_ideal("ideal 200 A release", &plant, 200.0, 0.0, 0.2e-3);
  plant.vref_v = 0.5;
  check_ideal("ideal 100 A release at 0.5 V", &plant, 100.0, 0.0, 0.2e-3);
  plant.vref_v = 1.0;
  plant.i_max_a = 40.0;
  plant.i_min_a = -20.0;
  check_ideal("ideal 200 A release in the window", &plant, 200.0, 0.0, 0.0);
  check_ideal("ideal 250 A step up in the window", &plant, 20.0, 270.0, 0.0);

  /* no step, no excursion */
  plant = default_plant();
  EXPECT_EQ("ideal with no step", model_ideal_step(&plant, 0.2e-3, 50.0, 50.0, 0.0, 100e-9, 0.01,
                                                   &ideal), 0);
  EXPECT_EQ("no step settles at 0", ideal.settle_s == 0.0, 1);
}


/* EVENT RECORD */
static void test_event(void) {
  model_event_cfg_t cfg, linear;
  model_event_t event;
  model_event_record_t record;
  model_cbs_solution_t sol;

  memset(&cfg, 0, sizeof(cfg));
  cfg.mode_tob = 1;
  cfg.headroom_mv = 1000;
  cfg.min_on = 10;
  cfg.vin_code = 3000;
  cfg.vref = 2000;
  cfg.plant = default_plant();
  cfg.plant.i_max_a = 40.0;
  cfg.plant.i_min_a = -32.0;

  model_event_reset(&event);
  memset(&linear, 0, sizeof(linear));
  EXPECT_EQ("trip in LINEAR opens nothing",
            model_event_trip(&event, &linear, 1, 0, 0, 1, 1, 1, 100, 0, 800), 0);
  EXPECT_EQ("trip opens", model_event_trip(&event, &cfg, 1, 0, 0, 1, 1, 1, 100, 100, 800), 1);
  EXPECT_EQ("second trip while open", model_event_trip(&event, &cfg, 1, 0, 0, 1, 1, 1, 200, 0, 5),
            0);
  EXPECT_EQ("clean trip", event.fallback, MODEL_FALLBACK_NONE);
  EXPECT_EQ("working load", event.i_work, 900);
  model_event_solve(&event, &cfg, 0, 39, 1960, 100, 0, &sol);
  EXPECT_EQ("first solve of a step up is high first", sol.high_first, 1);
  model_event_chk(&event, 1, 780, 0);
  EXPECT_EQ("capacitor estimate taken", event.di_est, 780);
  model_event_second(&event, 1, 1200);
  EXPECT_EQ("second step taken", event.second, 1);
  model_event_fault(&event, 1, 0);
  model_event_chk(&event, 1, 700, 1);
  EXPECT_EQ("first reason kept", event.fallback, MODEL_FALLBACK_PROTECTION);
  memset(&record, 0, sizeof(record));
  EXPECT_EQ("close", model_event_close(&event, 1, &record), 1);
  EXPECT_EQ("record estimate", record.di_est, 1200);
  EXPECT_EQ("record reason", record.fallback, MODEL_FALLBACK_PROTECTION);
  EXPECT_EQ("record not interrupted", record.interrupted, 0);

  /* reasons at the trip, in their order */
  model_event_trip(&event, &cfg, 1, 1, 0, 0, 0, 0, 0, 0, 0);
  EXPECT_EQ("protection first", event.fallback, MODEL_FALLBACK_PROTECTION);
  model_event_close(&event, 0, &record);
  EXPECT_EQ("no override after a trip fallback", record.overridden, 0);
  EXPECT_EQ("no estimate after a trip fallback", record.di_est, 0);
  model_event_trip(&event, &cfg, 1, 0, 0, 0, 0, 0, 0, 0, 0);
  EXPECT_EQ("window before the sum", event.fallback, MODEL_FALLBACK_VOLT_INVALID);
  model_event_close(&event, 1, &record);
  model_event_trip(&event, &cfg, 1, 0, 0, 1, 0, 0, 0, 0, 0);
  EXPECT_EQ("sum invalid", event.fallback, MODEL_FALLBACK_SUM_INVALID);
  model_event_close(&event, 1, &record);
  cfg.headroom_mv = 12000;
  model_event_trip(&event, &cfg, 1, 0, 0, 1, 1, 0, 0, 0, 0);
  EXPECT_EQ("headroom", event.fallback, MODEL_FALLBACK_HEADROOM);
  model_event_close(&event, 1, &record);
  cfg.headroom_mv = 1000;
  model_event_trip(&event, &cfg, 1, 0, 0, 1, 1, 0, 0, 500, -500);
  model_event_close(&event, 0, &record);
  EXPECT_EQ("not settled", record.fallback, MODEL_FALLBACK_NOT_SETTLED);
  model_event_trip(&event, &cfg, 1, 0, 0, 1, 1, 0, 0, 500, -500);
  model_event_fault(&event, 0, 1);
  model_event_close(&event, 0, &record);
  EXPECT_EQ("kill interrupts", record.interrupted, 1);
  EXPECT_EQ("kill is protection", record.fallback, MODEL_FALLBACK_PROTECTION);

  /* times around the ideal run of a 100 A step up, 40 A a phase */
  EXPECT_EQ("ideal times", model_event_times(&cfg, 0.2e-3, 0.985, 0.0, 100.0, 1e-3, 5.0, &record),
            0);
  EXPECT_EQ("t_on range ordered", record.t_lo[0] < record.t_hi[0], 1);
  EXPECT_EQ("t_on range above zero", record.t_lo[0] > 0, 1);
  EXPECT_EQ("t_off range ordered", record.t_lo[2] < record.t_hi[2], 1);
}

int model_selftest_run(void) {
  failures = 0;
  test_gain();
  test_average();
  test_step_limit();
  test_antiwindup();
  test_preset_and_swap();
  test_against_double();
  test_ontime_and_dither();
  test_slew_and_commit();
  test_protection();
  test_cbs_sides();
  test_cbs_rules();
  test_ideal();
  test_event();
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
