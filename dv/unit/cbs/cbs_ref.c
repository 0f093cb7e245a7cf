#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "model_cbs.h"

#ifdef __cplusplus
extern "C" {
#endif
void cbs_ref_seed(int seed);
void cbs_ref_pick_config(int kind, int *l_nh, int *c_uf, int *esr_uohm, int *vin_code, int *vref,
                         int *phases, int *i_max, int *i_min, int *t_on_max, int *t_off_max,
                         int *t_hold_max, int *min_on, int *headroom_mv);
void cbs_ref_config(int l_nh, int c_uf, int esr_uohm, int vin_code, int vref, int phases,
                    int i_max, int i_min, int t_on_max, int t_off_max, int t_hold_max, int min_on,
                    int headroom_mv);
void cbs_ref_pick_state(int kind, int *seg, int *tau, int *code, int *isum, int *i_load,
                        int *second_half);
int cbs_ref_check(int seg, int tau, int code, int isum, int i_load, int second_half,
                  int high_first, int limited, int cut, int radicand_neg, int headroom_low,
                  int t_on, int t_hold, int t_off, int hold_duty);
int cbs_ref_count(int which);
int cbs_ref_summary(void);
void cbs_ref_pick_carriers(int *period, int *mask, int *position0, int *position1,
                           int *position2, int *position3, int *position4, int *position5,
                           int *position6, int *position7);
void cbs_ref_carriers(int period, int mask, int position0, int position1, int position2,
                      int position3, int position4, int position5, int position6, int position7,
                      int takeover_ahead, int origin_ahead, int dead_lh);
void cbs_ref_deviations(int deviation0, int deviation1, int deviation2, int deviation3,
                        int deviation4, int deviation5, int deviation6, int deviation7);
#ifdef __cplusplus
}
#endif

#define TICK_S 3.0e-9
#define V_LSB 0.5e-3
#define I_LSB 0.09375
#define ISUM_MAX 16383
#define MAX_REPORTS 20

/* CONFIGURATION AND STATE KINDS */
enum {
  KIND_RANDOM,
  KIND_LIMITED,
  KIND_SATURATE,
  KIND_SECOND_HALF,
  KIND_PROJECTION,
  KIND_FEW_PHASES,
  KIND_UNEVEN_TWO,
  KIND_UNEVEN_THREE,
  KIND_ONE_PHASE
};

enum {
  SEG_FREE = 0,
  SEG_HIGH = 1,
  SEG_LOW = 2,
  SEG_HOLD = 3
};

/* COUNTERS */
enum {
  COUNT_CHECKED,
  COUNT_HIGH_FIRST,
  COUNT_LOW_FIRST,
  COUNT_LIMITED,
  COUNT_CUT,
  COUNT_HOLD_CUT,
  COUNT_ROUNDED_ZERO,
  COUNT_ROUNDED_MIN,
  COUNT_ROUND_KEPT,
  COUNT_HEADROOM,
  COUNT_CURVE_EDGE,
  COUNT_WINDOW_EDGE,
  COUNT_ROUND_EDGE,
  COUNT_CUT_EDGE,
  COUNT_RADICAND_EDGE,
  COUNT_HEADROOM_EDGE,
  COUNT_RULE_OUTSIDE,
  COUNT_LIMITED_RULE,
  COUNT_FAILED,
  COUNT_PROJECTED,
  COUNT_RELEASE,
  COUNT_CUT_ON,
  COUNT_CUT_HOLD,
  COUNT_CUT_OFF,
  COUNT_RULE_HIGH_FIRST,
  COUNT_RULE_LOW_FIRST,
  COUNT_SEG_FREE,
  COUNT_SEG_HIGH,
  COUNT_SEG_LOW,
  COUNT_SEG_HOLD,
  COUNT_CARRIERS,
  COUNT_CARRIER_EDGE,
  COUNT_END_FROM_DESIGN,
  NUM_COUNTS
};

static const char *count_names[NUM_COUNTS] = {
    "checked",          "high side first",      "low side first",
    "limited",          "cut",                  "load outside the window",
    "t_on to zero",     "t_on to min on",       "second half kept",
    "headroom low",     "curve edge accepted",  "window edge accepted",
    "rounding edge accepted", "cut edge accepted", "radicand at the curve accepted",
    "headroom edge accepted", "rule applied, load outside the window",
    "rule applied, limited", "failed",
    "projected over tau > 0", "releases", "t_on cut", "t_hold cut", "t_off cut",
    "rule applied, high first", "rule applied, low first", "free interval, tau > 0",
    "high-side interval, tau > 0", "low-side interval, tau > 0", "hold interval, tau > 0",
    "matched with carriers", "carriers or hold shift a tick off", "end from the design's instants"};

static long long counts[NUM_COUNTS];

/* worst error per instant, ticks and relative to the model */
static double worst_ticks[3];
static double worst_rel[3];
static double worst_share[3];  /* error over the allowed 1 tick + 1% */
static double worst_model[3];  /* model instant at the worst share */
static const char *instant_names[3] = {"t_on", "t_hold", "t_off"};

/* RANDOM SOURCE */
static uint64_t rng_state = 88172645463325252ull;

void cbs_ref_seed(int seed) {
  rng_state = 88172645463325252ull ^ ((uint64_t)(unsigned)seed * 0x9E3779B97F4A7C15ull);
  if (!rng_state) rng_state = 1;
  memset(counts, 0, sizeof(counts));
  memset(worst_ticks, 0, sizeof(worst_ticks));
  memset(worst_rel, 0, sizeof(worst_rel));
  memset(worst_share, 0, sizeof(worst_share));
  memset(worst_model, 0, sizeof(worst_model));
}

static uint64_t rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static int pick(int lo, int hi) { return lo + (int)(rng_next() % (uint64_t)(hi - lo + 1)); }
static double uniform(double lo, double hi) {
  return lo + (hi - lo) * ((double)(rng_next() >> 11) / 9007199254740992.0);
}
static int chance(int percent) { return pick(0, 99) < percent; }

/* PRESENT CONFIGURATION */
static struct {
  int l_nh, c_uf, esr_uohm, vin_code, vref, phases;
  int i_max, i_min, t_on_max, t_off_max, t_hold_max, min_on, headroom_mv;
  int kind;  /* of the last configuration drawn */
  model_cbs_plant_t plant;
} cfg;

void cbs_ref_pick_config(int kind, int *l_nh, int *c_uf, int *esr_uohm, int *vin_code, int *vref,
                         int *phases, int *i_max, int *i_min, int *t_on_max, int *t_off_max,
                         int *t_hold_max, int *min_on, int *headroom_mv) {
  double vin_mv, vo_mv;
  *l_nh = pick(60, 240);
  *c_uf = pick(500, 2000);
  *esr_uohm = pick(100, 1000);
  *vin_code = pick(1250, 3000);  /* 5 to 12 V */
  *vref = pick(1000, 3000);      /* 0.5 to 1.5 V */
  *phases = pick(1, 8);
  *i_max = pick(200, 700);
  *i_min = -pick(100, 500);
  *t_on_max = chance(80) ? 8000 : 8191;
  *t_off_max = chance(80) ? 8000 : 8191;
  *t_hold_max = chance(80) ? 8000 : 8191;
  *min_on = pick(4, 40);
  vin_mv = *vin_code * 4.0;
  vo_mv = *vref / 2.0;
  *headroom_mv = chance(50) ? 1000 : (int)floor(vin_mv - vo_mv) + pick(-3, 3);
  if (*headroom_mv < 0) *headroom_mv = 0;
  cfg.kind = kind;
  switch (kind) {
    case KIND_LIMITED:
      *i_max = pick(40, 220);
      *i_min = -pick(30, 220);
      break;
    case KIND_FEW_PHASES:
      /* offsets that do not cancel, and a ripple wide against the window */
      *phases = pick(1, 3);
      *l_nh = pick(60, 120);
      *i_max = pick(40, 220);
      *i_min = -pick(30, 220);
      break;
    case KIND_UNEVEN_TWO:
    case KIND_UNEVEN_THREE:
    case KIND_ONE_PHASE:
      /* carriers drawn apart from each other, so the sum keeps a ripple */
      *phases = kind == KIND_UNEVEN_TWO ? 2 : kind == KIND_UNEVEN_THREE ? 3 : 1;
      *l_nh = pick(60, 120);
      *i_max = pick(40, 220);
      *i_min = -pick(30, 220);
      break;
    case KIND_SATURATE:
      *t_on_max = chance(70) ? pick(5, 600) : 8000;
      *t_off_max = chance(70) ? pick(5, 600) : 8000;
      *t_hold_max = chance(70) ? pick(5, 600) : 8000;
      *i_max = pick(60, 400);
      *i_min = -pick(60, 400);
      break;
    case KIND_SECOND_HALF:
      *min_on = pick(4, 60);
      break;
    default:
      break;
  }
}

void cbs_ref_config(int l_nh, int c_uf, int esr_uohm, int vin_code, int vref, int phases,
                    int i_max, int i_min, int t_on_max, int t_off_max, int t_hold_max, int min_on,
                    int headroom_mv) {
  cfg.l_nh = l_nh;
  cfg.c_uf = c_uf;
  cfg.esr_uohm = esr_uohm;
  cfg.vin_code = vin_code;
  cfg.vref = vref;
  cfg.phases = phases;
  cfg.i_max = i_max;
  cfg.i_min = i_min;
  cfg.t_on_max = t_on_max;
  cfg.t_off_max = t_off_max;
  cfg.t_hold_max = t_hold_max;
  cfg.min_on = min_on;
  cfg.headroom_mv = headroom_mv;
  cfg.plant.phases = phases;
  cfg.plant.l_h = l_nh * 1e-9;
  cfg.plant.c_f = c_uf * 1e-6;
  cfg.plant.esr_ohm = esr_uohm * 1e-6;
  cfg.plant.vin_v = vin_code * 4e-3;
  cfg.plant.vref_v = vref * V_LSB;
  cfg.plant.i_max_a = i_max * I_LSB;
  cfg.plant.i_min_a = i_min * I_LSB;
  cfg.plant.t_on_max_s = t_on_max * TICK_S;
  cfg.plant.t_off_max_s = t_off_max * TICK_S;
  cfg.plant.t_hold_max_s = t_hold_max * TICK_S;
}

/* Summed-current slope of the interval that runs until the takeover */
static double seg_slope(int seg) {
  if (seg == SEG_HIGH) return model_cbs_m1(&cfg.plant);
  if (seg == SEG_LOW) return -model_cbs_m2(&cfg.plant);
  return 0.0;
}

static int clamp_int(int value, int lo, int hi) {
  return value < lo ? lo : (value > hi ? hi : value);
}

static void physical_state(int seg, int tau, int code, int isum, int i_load,
                           model_cbs_state_t *state) {
  state->v = code * V_LSB;
  state->isum_a = isum * I_LSB;
  state->iload_a = i_load * I_LSB;
  state->tau_s = tau * TICK_S;
  state->slope_a_s = seg_slope(seg);
}

/* Voltage code that puts the capacitor deviation dev_c (LSB) behind an ESR drop */
static int code_for(double dev_c, int delta) {
  double esr_lsb = cfg.esr_uohm * 1e-6 * I_LSB / V_LSB;
  return clamp_int((int)lround(cfg.vref - dev_c - esr_lsb * delta), 0, 4095);
}

void cbs_ref_pick_state(int kind, int *seg, int *tau, int *code, int *isum, int *i_load,
                        int *second_half) {
  int i_hi = cfg.phases * cfg.i_max;
  int i_lo = cfg.phases * cfg.i_min;
  int scale = cfg.phases * 320;  /* 30 A a phase */
  int delta;
  double dev_c;

  *seg = pick(0, 3);
  *tau = pick(0, 100);
  *second_half = chance(12);
  *i_load = pick(i_lo + (i_hi - i_lo) / 10, i_hi - (i_hi - i_lo) / 10);
  delta = pick(-scale, scale);
  dev_c = uniform(-300.0, 300.0);
  if (chance(30)) dev_c /= 8.0;

  switch (kind) {
    case KIND_LIMITED:
    case KIND_FEW_PHASES:
      /* a few loads outside the window */
      if (chance(5)) *i_load = chance(50) ? i_hi + pick(0, 200) : i_lo - pick(0, 200);
      delta = pick(-2 * scale, 2 * scale);
      break;
    case KIND_SECOND_HALF:
      *second_half = 1;
      *tau = pick(0, 40);
      delta = pick(-cfg.phases * 40, cfg.phases * 40);
      dev_c = uniform(-12.0, 12.0);
      if (chance(30)) delta /= 8;
      break;
    case KIND_PROJECTION:
      *tau = pick(0, 120);
      *seg = pick(0, 3);
      break;
    case KIND_UNEVEN_TWO:
    case KIND_UNEVEN_THREE:
    case KIND_ONE_PHASE:
      /* mostly a free interval or a hold, where the sum follows the carriers */
      if (chance(5)) *i_load = chance(50) ? i_hi + pick(0, 200) : i_lo - pick(0, 200);
      delta = pick(-2 * scale, 2 * scale);
      *tau = pick(0, 120);
      *seg = chance(80) ? (chance(50) ? SEG_FREE : SEG_HOLD) : pick(0, 3);
      break;
    default:
      break;
  }

  /* states next to the switching curve, from a free interval */
  if (kind != KIND_PROJECTION && kind != KIND_UNEVEN_TWO && kind != KIND_UNEVEN_THREE &&
      kind != KIND_ONE_PHASE && chance(10)) {
    double m1 = model_cbs_m1(&cfg.plant) * TICK_S / I_LSB;  /* LSB per tick */
    double m2 = model_cbs_m2(&cfg.plant) * TICK_S / I_LSB;
    double c_gain = cfg.plant.c_f * V_LSB / (I_LSB * TICK_S);  /* LSB tick per LSB */
    double m = delta >= 0 ? m1 : m2;
    double q = -(double)delta * fabs((double)delta) / (2.0 * m);
    *seg = SEG_FREE;
    *tau = 0;
    dev_c = q / c_gain + uniform(-2.0, 2.0);
  }

  *isum = clamp_int(*i_load - delta, -ISUM_MAX, ISUM_MAX);
  *code = code_for(dev_c, *i_load - *isum);
}

/* CARRIERS
   Positions are clocks since each phase's last carrier start in the clock of
   the request. A phase takes part when it is in the mask and its position is
   below the period, so a phase without a carrier start yet is drawn now and
   then with a position past the period. Its high side starts 1 + dead_lh
   ticks after the carrier start (a dead_lh of 0 acts as 1), and the model
   counts its carrier from there. */
static struct {
  int on;
  int period;
  int mask;
  int lead;
  int position[8];
  int deviation[8];    /* summed-current LSB */
  int takeover_ahead;  /* takeover less the request clock */
  int origin_ahead;    /* origin less the request clock */
} carriers;

void cbs_ref_pick_carriers(int *period, int *mask, int *position0, int *position1,
                           int *position2, int *position3, int *position4, int *position5,
                           int *position6, int *position7) {
  int *positions[8] = {position0, position1, position2, position3,
                       position4, position5, position6, position7};
  int start = 0;
  *period = pick(167, 667);  /* 2 to 0.5 MHz */
  *mask = (1 << cfg.phases) - 1;
  start = pick(0, *period - 1);
  for (int k = 0; k < 8; k++) {
    int position = (start + k * *period / cfg.phases + pick(-2, 2)) % *period;
    if (cfg.kind == KIND_UNEVEN_TWO || cfg.kind == KIND_UNEVEN_THREE || cfg.kind == KIND_ONE_PHASE)
      position = pick(0, *period - 1);
    *positions[k] = position < 0 ? position + *period : position;
    if (k < cfg.phases && chance(3)) *positions[k] = *period + pick(0, 400);
  }
}

void cbs_ref_carriers(int period, int mask, int position0, int position1, int position2,
                      int position3, int position4, int position5, int position6, int position7,
                      int takeover_ahead, int origin_ahead, int dead_lh) {
  int positions[8] = {position0, position1, position2, position3,
                      position4, position5, position6, position7};
  carriers.on = 1;
  carriers.period = period;
  carriers.mask = mask;
  memcpy(carriers.position, positions, sizeof(positions));
  carriers.takeover_ahead = takeover_ahead;
  carriers.origin_ahead = origin_ahead;
  carriers.lead = 1 + (dead_lh > 1 ? dead_lh : 1);
}

/* Each phase's deviation of its mean from the average, N times the phase's
   own in current LSB, as the phase manager gives it */
void cbs_ref_deviations(int deviation0, int deviation1, int deviation2, int deviation3,
                        int deviation4, int deviation5, int deviation6, int deviation7) {
  int deviations[8] = {deviation0, deviation1, deviation2, deviation3,
                       deviation4, deviation5, deviation6, deviation7};
  memcpy(carriers.deviation, deviations, sizeof(deviations));
}

/* Options for the phases that take part, with every position moved by nudge
   ticks, since a position within a tick of an edge can flip a phase's test */
static void carrier_options(model_cbs_options_t *options, int nudge) {
  int count = 0;
  options->carriers = 0;
  if (!carriers.on || carriers.period <= 0) return;
  for (int k = 0; k < 8 && k < cfg.phases; k++) {
    int position;
    if (!((carriers.mask >> k) & 1) || carriers.position[k] >= carriers.period) continue;
    position = (carriers.position[k] + carriers.takeover_ahead - carriers.lead + nudge) %
               carriers.period;
    if (position < 0) position += carriers.period;
    options->deviation_a[count] = carriers.deviation[k] * I_LSB;
    options->position_s[count++] = position * TICK_S;
  }
  options->carriers = count;
  options->period_s = carriers.period * TICK_S;
  options->origin_s = (carriers.origin_ahead - carriers.takeover_ahead) * TICK_S;
}

/* CHECK */
typedef struct {
  int high_first, limited, cut, radicand_neg;
  double t[3];  /* ticks: on, hold, off */
} answer_t;

/* The end condition moves the last interval by the summed ripple at the end
   instant, whose slope is up to m1 a tick, so one tick of the end moves a
   high-first t_off by up to m1 / m2 ticks. The check therefore takes the end
   from the design's own first interval and hold, and lets the last interval
   before the move be any whole tick within 1 tick + 1% of the model's. */
static int end_matches(const model_cbs_solution_t *trial, const model_cbs_detail_t *trial_detail,
                       const model_cbs_options_t *options, const answer_t *dut) {
  int high = trial->high_first;
  double before = trial_detail->last_before_s / TICK_S;
  double band = 1.0 + 0.01 * before;
  int one_phase = options->carriers == 1 && cfg.plant.phases == 1;
  double first = high ? dut->t[0] : dut->t[2];
  double seen = high ? dut->t[2] : dut->t[0];
  double max_s = high ? cfg.plant.t_off_max_s : cfg.plant.t_on_max_s;
  if (options->carriers <= 0) return 0;
  /* The design ends at its instants before rounding, each within half a tick
     of the one it reports. A limited result also takes the ripple at the end
     of its hold, which is tried on the same grid. */
  for (int x = (int)ceil(before - band); x <= (int)floor(before + band); x++) {
    if (x < 0) continue;
    for (int quarter = -4; quarter <= 4; quarter++) {
      for (int held = -4; held <= 4; held++) {
        double end_s = (first + dut->t[1] + x + 0.25 * quarter) * TICK_S;
        double ripple;
        if (!trial->limited && held != 0) continue;
        ripple = model_cbs_end_ripple(&cfg.plant, options, end_s);
        if (trial->limited)
          ripple -= model_cbs_end_ripple(&cfg.plant, options,
                                         (first + dut->t[1] + 0.25 * held) * TICK_S);
        /* at one phase a tie at a carrier edge or in the direction may go either way */
        for (int variant = 0; variant < (one_phase ? 3 : 1); variant++) {
          int cut = 0;
          double moved = model_cbs_limit_instant(
                             x * TICK_S + model_cbs_end_move(&cfg.plant, options, high, end_s,
                                                             ripple, variant),
                             max_s, &cut) /
                         TICK_S;
          if (fabs(seen - moved) <= 1.0 + 0.01 * moved) return 1;
        }
      }
    }
  }
  return 0;
}

static void model_ticks(const model_cbs_solution_t *sol, double t[3]) {
  t[0] = sol->t_on_s / TICK_S;
  t[1] = sol->t_hold_s / TICK_S;
  t[2] = sol->t_off_s / TICK_S;
}

static int within(double seen, double model) { return fabs(seen - model) <= 1.0 + 0.01 * model; }

static double edge_band(const model_cbs_detail_t *detail) {
  double larger = fabs(detail->t_on_raw_s) > fabs(detail->t_off_raw_s) ? fabs(detail->t_on_raw_s)
                                                                        : fabs(detail->t_off_raw_s);
  return TICK_S + 0.01 * larger;
}

int cbs_ref_check(int seg, int tau, int code, int isum, int i_load, int second_half,
                  int high_first, int limited, int cut, int radicand_neg, int headroom_low,
                  int t_on, int t_hold, int t_off, int hold_duty) {
  model_cbs_state_t state;
  model_cbs_options_t options;
  model_cbs_solution_t nominal, trial, open;
  model_cbs_detail_t detail, trial_detail;
  model_cbs_plant_t unbounded;
  answer_t dut;
  double band, model_t[3], open_t[3], maxima[3], headroom_gap;
  int sides[2] = {0, 0}, limits[2] = {0, 0}, rounds[3] = {0, 0, 0};
  int num_sides = 1, num_limits = 1, num_rounds = 1, num_levels = 1;
  double level_mins[2] = {0.0, 0.0};
  int cut_free = 0, matched = 0, edge = 0, failed = 0, end_moved = 0;
  double err_ticks[3] = {0.0, 0.0, 0.0};

  dut.high_first = high_first;
  dut.limited = limited;
  dut.cut = cut;
  dut.radicand_neg = radicand_neg;
  dut.t[0] = t_on;
  dut.t[1] = t_hold;
  dut.t[2] = t_off;

  physical_state(seg, tau, code, isum, i_load, &state);
  model_cbs_options_init(&options);
  options.carriers_run = seg == SEG_FREE || seg == SEG_HOLD;
  options.second_half = second_half;
  options.min_on_s = cfg.min_on * TICK_S;
  options.level_min_a = I_LSB;
  options.level_raise = 1;
  carrier_options(&options, 0);
  model_cbs_solve_ex(&cfg.plant, &state, &options, &nominal, &detail);
  model_ticks(&nominal, model_t);
  band = edge_band(&detail);
  counts[COUNT_CHECKED]++;
  if (tau > 0 && seg != SEG_FREE) counts[COUNT_PROJECTED]++;
  if (i_load < isum) counts[COUNT_RELEASE]++;

  /* headroom, Vin - Vo against the programmed minimum in mV */
  headroom_gap = cfg.vin_code * 4.0 - cfg.vref / 2.0 - cfg.headroom_mv;
  if ((headroom_gap < 0.0) != (headroom_low != 0)) {
    if (fabs(headroom_gap) <= 0.5) {
      counts[COUNT_HEADROOM_EDGE]++;
    } else {
      if (counts[COUNT_FAILED] < MAX_REPORTS)
        printf("headroom: Vin %d mV, Vo %.1f mV, minimum %d mV, flag %d\n", cfg.vin_code * 4,
               cfg.vref / 2.0, cfg.headroom_mv, headroom_low);
      failed = 1;
    }
  }
  if (headroom_gap < 0.0) counts[COUNT_HEADROOM]++;

  /* decisions the state leaves open next to a boundary */
  sides[0] = nominal.high_first;
  limits[0] = nominal.limited;
  rounds[0] = detail.rounded;
  if (!nominal.radicand_neg && fabs(detail.curve_s) <= band)
    sides[num_sides++] = !nominal.high_first;
  /* The limit test compares P with H_r, and a hold bound can leave no hold
     length to read that edge from, so P is compared as well */
  if (fabs(detail.window_s) <= band ||
      (detail.radicand > 0.0 &&
       fabs(sqrt(detail.radicand) - detail.ramp_margin_a) /
               (nominal.high_first ? model_cbs_m2(&cfg.plant) : model_cbs_m1(&cfg.plant)) <=
           band))
    limits[num_limits++] = !nominal.limited;
  if (detail.rounded >= 0) {
    double min_on = cfg.min_on * TICK_S;
    double t = detail.t_on_raw_s;
    if (fabs(t - min_on) <= band) rounds[num_rounds++] = detail.rounded == 2 ? 1 : 2;
    if (fabs(t - min_on / 2.0) <= band) rounds[num_rounds++] = detail.rounded == 0 ? 1 : 0;
  }

  /* an instant within a tick of its maximum may or may not be cut */
  unbounded = cfg.plant;
  unbounded.t_on_max_s = unbounded.t_off_max_s = unbounded.t_hold_max_s = 1.0;
  model_cbs_solve_ex(&unbounded, &state, &options, &open, NULL);
  model_ticks(&open, open_t);
  maxima[0] = cfg.t_on_max;
  maxima[1] = cfg.t_hold_max;
  maxima[2] = cfg.t_off_max;
  for (int i = 0; i < 3; i++)
    if (fabs(open_t[i] - maxima[i]) <= 1.0 + 0.01 * maxima[i]) cut_free = 1;

  /* the DUT's radicand at the curve, instants zero */
  if (radicand_neg && !nominal.radicand_neg) {
    if (fabs(detail.curve_s) <= band && t_on == 0 && t_hold == 0 && t_off == 0) {
      counts[COUNT_RADICAND_EDGE]++;
      matched = 1;
    }
  }

  /* A held level within a tick of G of one current LSB may or may not be raised.
     The level and the ripple at the hold's start both move with G. */
  level_mins[0] = I_LSB;
  if (nominal.limited && detail.hold_average_a > 0.0 &&
      fabs(detail.hold_average_a - I_LSB) <=
          (model_cbs_m1(&cfg.plant) + model_cbs_m2(&cfg.plant)) * TICK_S)
    level_mins[num_levels++] = detail.hold_average_a < I_LSB ? 0.0 : 2.0 * detail.hold_average_a;

  /* A position within a tick of an edge can flip a phase's test, and the
     hold shift G sets the hold's level, so both are also tried a tick off */
  for (int tries = 0; tries < (options.carriers > 0 ? 9 : 1) * num_levels && !matched; tries++) {
    int n = tries % (options.carriers > 0 ? 9 : 1);
    options.level_min_a = level_mins[tries / (options.carriers > 0 ? 9 : 1)];
    if (n == 0 && tries > 0) counts[COUNT_WINDOW_EDGE]++;
    static const int nudges[3] = {0, -1, 1};
    carrier_options(&options, nudges[n % 3]);
    options.hold_shift_extra_s = nudges[n / 3] * TICK_S;
    if (n > 0) counts[COUNT_CARRIER_EDGE]++;
    for (int a = 0; a < num_sides && !matched; a++) {
      for (int b = 0; b < num_limits && !matched; b++) {
        for (int c = 0; c < num_rounds && !matched; c++) {
          double t_model[3];
          int ok = 1, moved = 0;
          options.force_side = a ? sides[a] : -1;
          options.force_limited = b ? limits[b] : -1;
          options.force_round = c ? rounds[c] : -1;
          model_cbs_solve_ex(&cfg.plant, &state, &options, &trial, &trial_detail);
          model_ticks(&trial, t_model);

          ok = ok && dut.high_first == trial.high_first && dut.limited == trial.limited &&
               dut.radicand_neg == trial.radicand_neg && (cut_free || dut.cut == trial.cut);
          for (int i = 0; i < 3; i++) {
            int last = i == (trial.high_first ? 2 : 0);
            if (within(dut.t[i], t_model[i])) continue;
            /* a hold raised to one LSB takes each LSB tick of its charge's
               rounding as a tick */
            if (i == 1 && trial_detail.hold_raised &&
                fabs(dut.t[1] - t_model[1]) <= 4.0 + 0.01 * t_model[1])
              continue;
            if (last && end_matches(&trial, &trial_detail, &options, &dut)) {
              moved = 1;
              continue;
            }
            ok = 0;
          }
          if (ok) {
            matched = 1;
            end_moved = moved;
            edge = a || b || c;
            if (a) counts[COUNT_CURVE_EDGE]++;
            if (b) counts[COUNT_WINDOW_EDGE]++;
            if (c) counts[COUNT_ROUND_EDGE]++;
            for (int i = 0; i < 3; i++) err_ticks[i] = fabs(dut.t[i] - t_model[i]);
            memcpy(model_t, t_model, sizeof(model_t));
          }
        }
      }
    }
  }
  if (matched && options.carriers > 0) counts[COUNT_CARRIERS]++;
  if (matched && end_moved) counts[COUNT_END_FROM_DESIGN]++;
  carrier_options(&options, 0);
  options.hold_shift_extra_s = 0.0;
  options.level_min_a = I_LSB;
  carriers.on = 0;
  if (matched && !edge && cut_free && dut.cut != nominal.cut) counts[COUNT_CUT_EDGE]++;

  /* hold duty D = Vo / Vin */
  if (matched && limited && t_hold > 0) {
    double duty = cfg.plant.vref_v / cfg.plant.vin_v * 65536.0;
    if (fabs(hold_duty - duty) > 0.01 * duty + 2.0) {
      printf("hold duty %d, expected %.1f\n", hold_duty, duty);
      failed = 1;
    }
  }

  if (!matched) failed = 1;
  if (failed) counts[COUNT_FAILED]++;
  if (failed && counts[COUNT_FAILED] <= MAX_REPORTS) {
    printf("state: seg %d tau %d code %d isum %d i_load %d second_half %d | L %d nH C %d uF "
           "ESR %d uOhm Vin %d vref %d N %d window %d/%d max %d/%d/%d min_on %d\n",
           seg, tau, code, isum, i_load, second_half, cfg.l_nh, cfg.c_uf, cfg.esr_uohm,
           cfg.vin_code, cfg.vref, cfg.phases, cfg.i_max, cfg.i_min, cfg.t_on_max,
           cfg.t_hold_max, cfg.t_off_max, cfg.min_on);
    printf("  model: high_first %d limited %d cut %d radicand_neg %d t_on %.0f t_hold %.0f "
           "t_off %.0f (raw %.2f/%.2f/%.2f, curve %.2f, window %.2f ticks, rule %d)\n",
           nominal.high_first, nominal.limited, nominal.cut, nominal.radicand_neg, model_t[0],
           model_t[1], model_t[2], detail.t_on_raw_s / TICK_S, detail.t_hold_raw_s / TICK_S,
           detail.t_off_raw_s / TICK_S, detail.curve_s / TICK_S, detail.window_s / TICK_S,
           detail.rounded);
    printf("  seen:  high_first %d limited %d cut %d radicand_neg %d t_on %d t_hold %d t_off %d\n",
           high_first, limited, cut, radicand_neg, t_on, t_hold, t_off);
    if (options.carriers > 0) {
      printf("  carriers: period %d, origin %d ticks from the takeover, positions at the takeover",
             carriers.period, carriers.origin_ahead - carriers.takeover_ahead);
      for (int j = 0; j < options.carriers; j++) printf(" %.0f", options.position_s[j] / TICK_S);
      printf("\n  window: offsets %.2f/%.2f LSB, ramp margin %.2f LSB, hold shift %.2f ticks, "
             "held level %.2f LSB less ripple %.2f LSB, end ripple %.2f LSB\n",
             detail.offset_max_a / I_LSB, detail.offset_min_a / I_LSB,
             detail.ramp_margin_a / I_LSB, detail.hold_shift_s / TICK_S,
             detail.hold_level_a / I_LSB, detail.hold_ripple_a / I_LSB,
             detail.end_ripple_a / I_LSB);
    }
    for (int i = 0; i < 3; i++) err_ticks[i] = fabs(dut.t[i] - model_t[i]);
  }

  /* statistics against the answer that matched, or the nominal one */
  for (int i = 0; i < 3; i++) {
    double share = err_ticks[i] / (1.0 + 0.01 * model_t[i]);
    if (err_ticks[i] > worst_ticks[i]) worst_ticks[i] = err_ticks[i];
    if (share > worst_share[i]) {
      worst_share[i] = share;
      worst_model[i] = model_t[i];
    }
    if (model_t[i] >= 20.0 && err_ticks[i] / model_t[i] > worst_rel[i])
      worst_rel[i] = err_ticks[i] / model_t[i];
  }
  for (int i = 0; i < 3; i++)
    if (open_t[i] > maxima[i]) counts[COUNT_CUT_ON + i]++;
  if (detail.rounded == 0 || detail.rounded == 1)
    counts[nominal.high_first ? COUNT_RULE_HIGH_FIRST : COUNT_RULE_LOW_FIRST]++;
  if (tau > 0 && seg >= 0 && seg <= 3) counts[COUNT_SEG_FREE + seg]++;
  if (nominal.high_first) counts[COUNT_HIGH_FIRST]++;
  else counts[COUNT_LOW_FIRST]++;
  if (nominal.limited) counts[COUNT_LIMITED]++;
  if (nominal.cut) counts[COUNT_CUT]++;
  if (detail.hold_cut || detail.hold_raised) counts[COUNT_HOLD_CUT]++;
  if (detail.rounded == 0) counts[COUNT_ROUNDED_ZERO]++;
  if (detail.rounded == 1) counts[COUNT_ROUNDED_MIN]++;
  if (nominal.limited && (detail.rounded == 0 || detail.rounded == 1)) {
    counts[COUNT_LIMITED_RULE]++;
    if (detail.hold_cut || detail.hold_raised) counts[COUNT_RULE_OUTSIDE]++;
  }
  if (detail.rounded == 2) counts[COUNT_ROUND_KEPT]++;
  return failed;
}

int cbs_ref_count(int which) {
  return which >= 0 && which < NUM_COUNTS ? (int)counts[which] : -1;
}

int cbs_ref_summary(void) {
  for (int i = 0; i < 3; i++)
    printf("worst %-6s error: %.0f ticks, %.2f%% of the model (instants of 20 ticks and more), "
           "%.2f of the allowed error (model %.0f ticks)\n",
           instant_names[i], worst_ticks[i], 100.0 * worst_rel[i], worst_share[i], worst_model[i]);
  for (int i = 0; i < NUM_COUNTS; i++) printf("  %-32s %lld\n", count_names[i], counts[i]);
  return (int)counts[COUNT_FAILED];
}
