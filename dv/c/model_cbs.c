#include "model_cbs.h"

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "plant.h"

#define TICK_S PLANT_TICK_S
#define IDEAL_MAX_TICKS 2000000
#define IDEAL_TAIL_S 20e-6
#define IDEAL_CHARGE_TAU_S 5e-6

/* SLOPES */
double model_cbs_m1(const model_cbs_plant_t *plant) {
  return plant->phases * (plant->vin_v - plant->vref_v) / plant->l_h;
}

double model_cbs_m2(const model_cbs_plant_t *plant) {
  return plant->phases * plant->vref_v / plant->l_h;
}

/* ROUNDING AND MAXIMA */
static double nearest_tick(double t_s) { return floor(t_s / TICK_S + 0.5) * TICK_S; }

static double limit_instant(double t_s, double max_s, int *cut) {
  double t = nearest_tick(t_s);
  double top = nearest_tick(max_s);
  if (t < 0.0) t = 0.0;
  if (t > top) {
    t = top;
    *cut = 1;
  }
  return t;
}

/* An instant above its maximum after rounding counts as the maximum, a
   negative one as zero, and any other keeps its fraction of a tick */
static double in_range(double t_s, double max_s) {
  double top = nearest_tick(max_s);
  if (nearest_tick(t_s) > top) return top;
  return t_s < 0.0 ? 0.0 : t_s;
}

/* CARRIERS
   Ripple of one phase about its own average, in summed-current units, at a
   carrier position q (s) with the high side in the first D T. */
static double carrier_wrap(double q, double period) {
  double r = fmod(q, period);
  return r < 0.0 ? r + period : r;
}

static double carrier_ripple(double q, double period, double duty, double m1, double m2,
                             double k) {
  if (q < duty * period) return m1 * q - k * period / 2.0;
  return k * period / 2.0 - m2 * (q - duty * period);
}

/* Hold of the limited solution at a level above (high first) or below the
   load, with the ramps taken at that level, infinite at a level of zero or less */
static double hold_length(int high_first, double qp, double dp, double level, double m1,
                          double m2) {
  if (level <= 0.0) return HUGE_VAL;
  if (high_first)
    return (qp - (level * level - dp * dp) / (2.0 * m1) - level * level / (2.0 * m2)) / level;
  return (-qp - (level * level - dp * dp) / (2.0 * m2) - level * level / (2.0 * m1)) / level;
}

void model_cbs_options_init(model_cbs_options_t *options) {
  memset(options, 0, sizeof(*options));
  options->force_side = -1;
  options->force_limited = -1;
  options->force_round = -1;
}

/* SOLVER */
void model_cbs_solve_ex(const model_cbs_plant_t *plant, const model_cbs_state_t *state,
                        const model_cbs_options_t *options, model_cbs_solution_t *out,
                        model_cbs_detail_t *detail) {
  model_cbs_options_t defaults;
  model_cbs_detail_t scratch;
  double m1 = model_cbs_m1(plant);
  double m2 = model_cbs_m2(plant);
  double duty = plant->vref_v / plant->vin_v;
  double i_hi = plant->phases * plant->i_max_a;
  double i_lo = plant->phases * plant->i_min_a;
  double delta, v_c, charge, tau, slope, dp, qp, taken, m_curve, radicand, root;
  double t_on, t_off, t_hold = 0.0, head, ramp, level;
  int high_first, limited, forced;

  if (!options) {
    model_cbs_options_init(&defaults);
    options = &defaults;
  }
  if (!detail) detail = &scratch;
  memset(out, 0, sizeof(*out));
  memset(detail, 0, sizeof(*detail));
  detail->rounded = -1;
  out->hold_duty = duty;

  /* state and projection to the takeover */
  delta = state->iload_a - state->isum_a;
  v_c = state->v + plant->esr_ohm * delta;
  charge = plant->c_f * (plant->vref_v - v_c);
  tau = state->tau_s;
  slope = state->slope_a_s;
  dp = delta - slope * tau;
  qp = charge + delta * tau - slope * tau * tau / 2.0;
  detail->delta_a = dp;
  detail->charge_c = qp;

  /* phases on their carriers carry the sum's ripple to the takeover; the
     first interval starts from that sum, while the side, the radicand and the
     hold's charge terms keep the sampled one */
  taken = dp;
  if (options->carriers > 0 && options->carriers_run && tau > 0.0) {
    double k = m1 * m2 / (m1 + m2);
    double carried = 0.0;
    for (int j = 0; j < options->carriers; j++) {
      double at = options->position_s[j];
      carried += carrier_ripple(carrier_wrap(at, options->period_s), options->period_s, duty, m1,
                                m2, k) -
                 carrier_ripple(carrier_wrap(at - tau, options->period_s), options->period_s,
                                duty, m1, m2, k);
    }
    detail->carried_a = carried / plant->phases;
    taken = dp - detail->carried_a;
  }

  /* switching curve */
  m_curve = dp >= 0.0 ? m1 : m2;
  high_first = qp >= -dp * fabs(dp) / (2.0 * m_curve);
  forced = options->force_side >= 0 && options->force_side != high_first;
  if (options->force_side >= 0) high_first = options->force_side;
  out->high_first = high_first;

  if (high_first) {
    radicand = duty * (dp * dp + 2.0 * m1 * qp);
  } else {
    radicand = (1.0 - duty) * (dp * dp - 2.0 * m2 * qp);
  }
  detail->radicand = radicand;
  if (radicand < 0.0 && !forced) {
    out->radicand_neg = 1;
    return;
  }
  root = radicand > 0.0 ? sqrt(radicand) : 0.0;
  if (high_first) {
    t_on = (taken + root) / m1;
    t_off = root / m2;
  } else {
    t_off = (root - taken) / m2;
    t_on = root / m1;
  }

  /* the interval that vanishes on the curve, on either side */
  detail->curve_s = dp >= 0.0 ? t_off : t_on;

  /* phase offsets, the ripple at the origin and the deviation of the phase's
     mean, move the window of the sum */
  if (options->carriers > 0) {
    double k = m1 * m2 / (m1 + m2);
    double period = options->period_s;
    double offset_max = -HUGE_VAL, offset_min = HUGE_VAL, offset_sum = 0.0;
    for (int j = 0; j < options->carriers; j++) {
      double q = carrier_wrap(options->position_s[j] + options->origin_s, period);
      double offset = carrier_ripple(q, period, duty, m1, m2, k) + options->deviation_a[j];
      if (offset > offset_max) offset_max = offset;
      if (offset < offset_min) offset_min = offset;
      offset_sum += offset;
    }
    /* the sampled sum already holds the offsets' mean */
    i_hi += offset_sum / plant->phases - offset_max;
    i_lo += offset_sum / plant->phases - offset_min;
    detail->offset_max_a = offset_max;
    detail->offset_min_a = offset_min;
  }

  /* current window */
  if (high_first) {
    head = i_hi - state->iload_a;
    limited = state->iload_a + root > i_hi;
  } else {
    head = state->iload_a - i_lo;
    limited = state->iload_a - root < i_lo;
  }
  detail->ramp_margin_a = head;

  /* hold bound: an earlier hold for a phase whose carrier would carry it out,
     only with a level above the load and a ramp bound after the takeover */
  ramp = high_first ? (head + taken) / m1 : (head - taken) / m2;
  if (options->carriers > 0 && head > 0.0 && ramp > 0.0) {
    double k = m1 * m2 / (m1 + m2);
    double period = options->period_s;
    double edge_at = duty * period;
    double offset_max = detail->offset_max_a, offset_min = detail->offset_min_a;
    double shift = 0.0;
    for (int j = 0; j < options->carriers; j++) {
      double o = carrier_ripple(carrier_wrap(options->position_s[j] + options->origin_s, period),
                                period, duty, m1, m2, k) +
                 options->deviation_a[j];
      double q = carrier_wrap(options->position_s[j] + ramp, period);
      double edge, excess;
      if (high_first) {
        edge = q < edge_at ? -q : period - q;
        excess = (o - offset_max) + m1 * edge + k * period;
      } else {
        edge = edge_at - q;
        excess = (offset_min - o) + m2 * edge + k * period;
      }
      if (excess > (m1 + m2) * (edge > 0.0 ? edge : 0.0)) {
        double start = edge - (excess > 0.0 ? excess : 0.0) / (m1 + m2);
        if (start < shift) shift = start;
      }
    }
    if (shift < 0.0) shift += options->hold_shift_extra_s;
    if (shift > 0.0) shift = 0.0;
    /* the hold starts no earlier than the takeover, at the present current */
    if (ramp + shift < 0.0) shift = -ramp;
    detail->hold_shift_s = shift;
    head += (high_first ? m1 : m2) * shift;
  }
  /* in the hold every phase runs on its carrier from the hold's start, so the
     sum holds the level there less the summed ripple there; a start before
     the takeover holds from the takeover */
  level = head;
  if (options->carriers > 0) {
    double start = high_first ? (head + taken) / m1 : (head - taken) / m2;
    double ripple = model_cbs_end_ripple(plant, options, start > 0.0 ? start : 0.0);
    detail->hold_ripple_a = ripple;
    level = high_first ? head - ripple : head + ripple;
  }
  detail->window_s = hold_length(high_first, qp, dp, head, m1, m2);
  detail->hold_s = hold_length(high_first, qp, dp, level, m1, m2);
  detail->hold_level_a = head;
  detail->hold_average_a = level;
  if (options->force_limited >= 0) limited = options->force_limited;
  out->limited = limited;
  if (limited) {
    if (high_first) {
      t_on = (head + taken) / m1;
      t_off = level / m2;
    } else {
      t_off = (head - taken) / m2;
      t_on = level / m1;
    }
    t_hold = detail->hold_s;
    /* a level short of one LSB is raised to it, the first ramp extended to reach it */
    if (level < options->level_min_a && options->level_raise) {
      double raise = options->level_min_a - level;
      detail->hold_raised = 1;
      level = options->level_min_a;
      if (high_first) {
        t_on += raise / m1;
        t_off = level / m2;
      } else {
        t_off += raise / m2;
        t_on = level / m1;
      }
      t_hold = hold_length(high_first, qp, dp, level, m1, m2);
    } else if (level <= 0.0 || level < options->level_min_a) {
      detail->hold_cut = 1;
      t_hold = plant->t_hold_max_s;
      out->cut = 1;
    }
  }
  detail->t_on_raw_s = t_on;
  detail->t_hold_raw_s = t_hold;
  detail->t_off_raw_s = t_off;

  /* minimum on-time in the second interval, limited results too with their hold kept */
  if (options->second_half && options->min_on_s > 0.0) {
    double t_on_ticks = nearest_tick(t_on);
    int branch = 2;
    if (t_on_ticks < options->min_on_s) branch = t_on_ticks < options->min_on_s / 2.0 ? 0 : 1;
    if (options->force_round >= 0) branch = options->force_round;
    detail->rounded = branch;
    if (branch != 2) {
      double t_on_new = branch == 0 ? 0.0 : options->min_on_s;
      if (high_first) {
        double excess = m1 * t_on_new - taken;
        t_off = (excess > 0.0 ? excess : 0.0) / m2;
      } else {
        t_off = (m1 * t_on_new - taken) / m2;
      }
      t_on = t_on_new;
    }
  }

  /* rounding and maxima */
  out->t_on_s = limit_instant(t_on, plant->t_on_max_s, &out->cut);
  out->t_off_s = limit_instant(t_off, plant->t_off_max_s, &out->cut);
  out->t_hold_s = limit_instant(t_hold, plant->t_hold_max_s, &out->cut);

  /* end condition: the sum ends at the load plus the summed ripple there,
     from the instants in range but not yet rounded; the last ramp of a
     limited result starts from the level held plus the summed ripple at the
     hold's end */
  detail->last_before_s = high_first ? out->t_off_s : out->t_on_s;
  if (options->carriers > 0) {
    double on = in_range(t_on, plant->t_on_max_s);
    double off = in_range(t_off, plant->t_off_max_s);
    double hold = in_range(t_hold, plant->t_hold_max_s);
    double ripple = model_cbs_end_ripple(plant, options, on + hold + off);
    detail->end_ripple_a = ripple;
    if (limited) {
      detail->held_ripple_a = model_cbs_end_ripple(plant, options, (high_first ? on : off) + hold);
      ripple -= detail->held_ripple_a;
    }
    if (high_first)
      out->t_off_s = limit_instant(
          off + model_cbs_end_move(plant, options, 1, on + hold + off, ripple, 0),
          plant->t_off_max_s, &out->cut);
    else
      out->t_on_s = limit_instant(
          on + model_cbs_end_move(plant, options, 0, on + hold + off, ripple, 0),
          plant->t_on_max_s, &out->cut);
  }
}

/* The summed average after the handback is the sum less the summed ripple.
   Over the last ramp it moves by (m1 + m2) / N for every phase on the part of
   its carrier that runs the other way (its high part under a low-side ramp),
   m2 or m1 on average, which the move takes for N above one. At one phase the
   average stands still on the other part, so the end is moved across it to
   the part where the average moves, and within that part at m1 + m2. */
double model_cbs_end_move(const model_cbs_plant_t *plant, const model_cbs_options_t *options,
                          int high_first, double end_s, double short_a, int variant) {
  double m1 = model_cbs_m1(plant);
  double m2 = model_cbs_m2(plant);
  double duty = plant->vref_v / plant->vin_v;
  double period = options->period_s;
  double move, reach, theta, extra;
  int forward;
  if (options->carriers != 1 || plant->phases != 1)
    return high_first ? -short_a / m2 : short_a / m1;
  double tie = 2.0 * TICK_S / period;  /* cycles */
  double room;
  int active, flip;
  move = (high_first ? -short_a : short_a) / (m1 + m2);
  reach = fabs(move) / period;
  forward = move > 0.0;
  if (variant == 2 && reach <= tie) forward = !forward;
  theta = carrier_wrap(options->position_s[0] + end_s, period) / period;
  /* the part where the average moves, and the room left in it */
  active = high_first ? theta < duty : theta >= duty;
  if (high_first)
    room = forward ? duty - theta : theta;
  else
    room = forward ? 1.0 - theta : theta - duty;
  flip = variant == 1 && fabs(reach - room) <= tie;
  if (active)
    extra = (reach <= room) != flip ? 0.0 : (high_first ? 1.0 - duty : duty);
  else if (high_first)
    extra = forward ? 1.0 - theta : theta - duty;
  else
    extra = forward ? duty - theta : theta;
  return move + (forward ? extra : -extra) * period;
}

double model_cbs_end_ripple(const model_cbs_plant_t *plant, const model_cbs_options_t *options,
                            double end_s) {
  double m1 = model_cbs_m1(plant);
  double m2 = model_cbs_m2(plant);
  double k = m1 * m2 / (m1 + m2);
  double duty = plant->vref_v / plant->vin_v;
  double ripple = 0.0;
  for (int j = 0; j < options->carriers; j++)
    ripple += carrier_ripple(carrier_wrap(options->position_s[j] + end_s, options->period_s),
                             options->period_s, duty, m1, m2, k);
  return ripple / plant->phases;
}

double model_cbs_limit_instant(double t_s, double max_s, int *cut) {
  return limit_instant(t_s, max_s, cut);
}

void model_cbs_solve(const model_cbs_plant_t *plant, const model_cbs_state_t *state,
                     model_cbs_solution_t *out) {
  model_cbs_solve_ex(plant, state, NULL, out, NULL);
}

/* IDEAL CONTROLLER */
enum { IDEAL_FIRST, IDEAL_HOLD, IDEAL_SECOND, IDEAL_LOAD };

typedef struct {
  plant_t plant;
  int phases;
  uint16_t high_word;
  uint16_t low_word;
  double vref_v;
  int period;                   /* carrier period in ticks, 0 without carriers */
  int position[PLANT_PHASES];   /* carrier position of each phase */
  double carry[PLANT_PHASES];   /* fraction of the edge tick still owed */
} ideal_rig_t;

static double rig_isum(const plant_t *plant) {
  double sum = 0.0;
  for (int k = 0; k < PLANT_PHASES; k++) sum += plant->i_a[k];
  return sum;
}

static void rig_advance(ideal_rig_t *rig) {
  if (rig->period <= 0) return;
  for (int k = 0; k < rig->phases; k++) rig->position[k] = (rig->position[k] + 1) % rig->period;
}

static void rig_step_word(ideal_rig_t *rig, uint16_t word) {
  plant_step(&rig->plant, &word, 1);
  rig_advance(rig);
}

static void rig_step(ideal_rig_t *rig, int high) {
  rig_step_word(rig, high ? rig->high_word : rig->low_word);
}

/* Duty that holds a phase's current at the present output voltage */
static double rig_hold_duty(const ideal_rig_t *rig, int k) {
  return (rig->plant.vout_v + rig->plant.dcr_ohm[k] * rig->plant.i_a[k]) / rig->plant.vin_v;
}

/* Gates of one tick with every phase on its own carrier at the duty, or at
   its holding duty when duty is negative. The tick that holds the edge is
   high when the owed fractions add up to a tick, so that the average duty is
   exact and a long hold does not creep. */
static uint16_t rig_carrier_word(ideal_rig_t *rig, double duty) {
  uint16_t word = 0;
  for (int k = 0; k < rig->phases; k++) {
    double edge = (duty < 0.0 ? rig_hold_duty(rig, k) : duty) * rig->period;
    double q = rig->position[k];
    int high = q + 1.0 <= edge;
    if (!high && q < edge) {
      rig->carry[k] += edge - q;
      if (rig->carry[k] >= 1.0) {
        rig->carry[k] -= 1.0;
        high = 1;
      }
    }
    word |= (uint16_t)(high ? 1u << k : 1u << (PLANT_PHASES + k));
  }
  return word;
}

/* Extreme of one phase if a hold on its carrier began now: the peak for a
   high-first sequence, the trough for a low-first one. */
static double rig_hold_extreme(const ideal_rig_t *rig, int k, int high_first) {
  double i = rig->plant.i_a[k];
  double drop = rig->plant.vout_v + rig->plant.dcr_ohm[k] * i;
  double rise = (rig->plant.vin_v - drop) / rig->plant.l_h[k] * TICK_S;
  double fall = drop / rig->plant.l_h[k] * TICK_S;
  double edge = rig_hold_duty(rig, k) * rig->period;
  double q = rig->position[k];
  if (high_first) return q < edge ? i + rise * (edge - q) : i + fall * (q - edge);
  return q < edge ? i - rise * q : i - fall * (rig->period - q);
}

/* A hold started after one more tick of the first ramp keeps every phase
   inside the window */
static int rig_hold_fits_after(const ideal_rig_t *rig, int high_first, double i_max,
                               double i_min) {
  ideal_rig_t copy = *rig;
  rig_step(&copy, high_first);
  for (int k = 0; k < copy.phases; k++) {
    double extreme = rig_hold_extreme(&copy, k, high_first);
    if (high_first ? extreme > i_max : extreme < i_min) return 0;
  }
  return 1;
}

/* Summed current after one tick with the given gates, without stepping */
static double rig_peek(const ideal_rig_t *rig, int high) {
  uint16_t word = high ? rig->high_word : rig->low_word;
  double sum = 0.0;
  for (int k = 0; k < rig->phases; k++) sum += plant_peek_current(&rig->plant, k, &word, 1);
  return sum;
}

/* Capacitor voltage error at the end of the second ramp started now. The ramp
   runs on the true plant, so it integrates the actual output voltage. The
   error grows with a later switch on both sides. */
static double rig_predict(const ideal_rig_t *rig, int high_first) {
  ideal_rig_t copy = *rig;
  for (int n = 0; n < IDEAL_MAX_TICKS; n++) {
    double isum = rig_isum(&copy.plant);
    double iload = plant_load_current(&copy.plant);
    if (high_first ? isum <= iload : isum >= iload) break;
    rig_step(&copy, !high_first);
  }
  return high_first ? copy.plant.vc_v - copy.vref_v : copy.vref_v - copy.plant.vc_v;
}

static void rig_setup(ideal_rig_t *rig, const model_cbs_plant_t *cfg, double dcr_ohm) {
  int phases = cfg->phases < 1 ? 1 : (cfg->phases > PLANT_PHASES ? PLANT_PHASES : cfg->phases);
  memset(rig, 0, sizeof(*rig));
  plant_init(&rig->plant);
  for (int k = 0; k < PLANT_PHASES; k++) plant_set_phase(&rig->plant, k, cfg->l_h, dcr_ohm);
  plant_set_output(&rig->plant, cfg->c_f, cfg->esr_ohm);
  plant_set_vin(&rig->plant, cfg->vin_v);
  rig->phases = phases;
  rig->high_word = (uint16_t)((1u << phases) - 1u);
  rig->low_word = (uint16_t)(rig->high_word << PLANT_PHASES);
  rig->vref_v = cfg->vref_v;
}

static void rig_state(ideal_rig_t *rig, double vc_v, double isum_a, double iload_a) {
  plant_set_load(&rig->plant, iload_a, 0.0);
  plant_set_state(&rig->plant, vc_v, 0.0);
  for (int k = 0; k < rig->phases; k++) rig->plant.i_a[k] = isum_a / rig->phases;
  rig->plant.vout_v = vc_v + rig->plant.esr_ohm * (isum_a - iload_a);
}

typedef struct {
  double peak_v;
  long long last_out;  /* last tick outside the band, -1 for none */
  long long tick;
} ideal_track_t;

static void track(ideal_track_t *tr, const ideal_rig_t *rig, double band_v) {
  double dev = rig->plant.vout_v - rig->vref_v;
  if (fabs(dev) > fabs(tr->peak_v)) tr->peak_v = dev;
  if (fabs(dev) > band_v) tr->last_out = tr->tick;
  tr->tick++;
}

/* Gate of one hold tick: constant current at the window edge, never past it */
static int rig_hold_gate(const ideal_rig_t *rig, int high_first, double i_hi, double i_lo) {
  if (high_first) return rig_peek(rig, 1) <= i_hi;
  return rig_peek(rig, 0) < i_lo;
}

/* Error of the balance with one tick of the given gates first */
static double rig_predict_after_word(const ideal_rig_t *rig, uint16_t word, int high_first) {
  ideal_rig_t copy = *rig;
  rig_step_word(&copy, word);
  return rig_predict(&copy, high_first);
}

static double rig_predict_after(const ideal_rig_t *rig, int high, int high_first) {
  return rig_predict_after_word(rig, high ? rig->high_word : rig->low_word, high_first);
}

/* Runs the sequence from the present state of the rig, then holds the load.
   The switch is taken at the last tick that leaves the balance short, and the
   second ramp then trims the rest with single ticks of the first ramp's gates
   that keep it short. A switch on the tick grid alone would
   leave up to P tick / (D C) on the output, about 1 mV for a 100 A step up. */
static int ideal_sequence(ideal_rig_t *rig, const model_cbs_plant_t *cfg, double band_v,
                          ideal_track_t *tr, model_ideal_t *out) {
  model_cbs_state_t state;
  model_cbs_solution_t plan;
  double i_hi = rig->phases * cfg->i_max_a;
  double i_lo = rig->phases * cfg->i_min_a;
  int phase = IDEAL_FIRST;
  int high_first;
  long long on = 0, off = 0, hold = 0, tail = 0;
  long long tail_ticks = (long long)(IDEAL_TAIL_S / TICK_S);

  /* side of the curve from the true state */
  state.v = rig->plant.vout_v;
  state.isum_a = rig_isum(&rig->plant);
  state.iload_a = plant_load_current(&rig->plant);
  state.tau_s = 0.0;
  state.slope_a_s = 0.0;
  model_cbs_solve(cfg, &state, &plan);
  high_first = plan.high_first;
  out->high_first = high_first;
  out->iph_max_a = -1e9;
  out->iph_min_a = 1e9;

  for (long long n = 0; n < IDEAL_MAX_TICKS; n++) {
    double isum = rig_isum(&rig->plant);
    double iload = plant_load_current(&rig->plant);
    int high = 0;

    uint16_t word = 0;
    int carriers = 0;

    if (phase == IDEAL_FIRST) {
      if (rig->period > 0) {
        if (!rig_hold_fits_after(rig, high_first, cfg->i_max_a, cfg->i_min_a)) phase = IDEAL_HOLD;
      } else {
        double next = rig_peek(rig, high_first);
        if (high_first ? next > i_hi : next < i_lo) phase = IDEAL_HOLD;
      }
    }
    if (phase == IDEAL_FIRST || phase == IDEAL_HOLD) {
      if (phase == IDEAL_HOLD && rig->period > 0) {
        word = rig_carrier_word(rig, -1.0);
        carriers = 1;
        if (rig_predict_after_word(rig, word, high_first) >= 0.0) phase = IDEAL_SECOND;
      } else {
        int gate = phase == IDEAL_FIRST ? high_first : rig_hold_gate(rig, high_first, i_hi, i_lo);
        if (rig_predict_after(rig, gate, high_first) >= 0.0) phase = IDEAL_SECOND;
        high = gate;
      }
    }
    if (phase == IDEAL_SECOND && (high_first ? isum <= iload : isum >= iload)) {
      out->end_dev_v = rig->plant.vc_v - rig->vref_v;
      phase = IDEAL_LOAD;
    }

    switch (phase) {
      case IDEAL_FIRST:
      case IDEAL_HOLD:
        break;
      case IDEAL_SECOND: {
        /* a trim tick only where the balance stays short, since the ticks grow
           smaller toward the end of the ramp */
        int trim = 0;
        if (rig_predict(rig, high_first) < 0.0)
          trim = rig_predict_after(rig, high_first, high_first) <= 0.0;
        high = trim ? high_first : !high_first;
        break;
      }
      default: {
        /* load held exactly, with a slow charge term against the tick ripple */
        double target = iload + cfg->c_f * (rig->vref_v - rig->plant.vc_v) / IDEAL_CHARGE_TAU_S;
        high = fabs(rig_peek(rig, 1) - target) < fabs(rig_peek(rig, 0) - target);
        break;
      }
    }

    if (phase == IDEAL_HOLD) {
      hold++;
    } else if (phase != IDEAL_LOAD) {
      if (high) {
        on++;
      } else {
        off++;
      }
    }
    if (phase == IDEAL_HOLD && carriers)
      rig_step_word(rig, word);
    else
      rig_step(rig, high);
    track(tr, rig, band_v);
    if (phase != IDEAL_LOAD) {
      for (int k = 0; k < rig->phases; k++) {
        if (rig->plant.i_a[k] > out->iph_max_a) out->iph_max_a = rig->plant.i_a[k];
        if (rig->plant.i_a[k] < out->iph_min_a) out->iph_min_a = rig->plant.i_a[k];
      }
    }
    if (phase == IDEAL_LOAD && ++tail >= tail_ticks) break;
  }

  out->t_on_s = on * TICK_S;
  out->t_off_s = off * TICK_S;
  out->t_hold_s = hold * TICK_S;
  out->peak_v = tr->peak_v;
  out->settle_s = tr->last_out < 0 ? 0.0 : (tr->last_out + 1) * TICK_S;
  return phase == IDEAL_LOAD ? 0 : -1;
}

int model_ideal_step(const model_cbs_plant_t *plant, double dcr_ohm, double i_from_a,
                     double i_to_a, double edge_s, double delay_s, double band_v,
                     model_ideal_t *out) {
  ideal_rig_t rig;
  ideal_track_t tr = {0.0, -1, 0};
  long long delay = (long long)floor(delay_s / TICK_S + 0.5);
  double i_each, duty, acc = 0.5;

  memset(out, 0, sizeof(*out));
  rig_setup(&rig, plant, dcr_ohm);
  i_each = i_from_a / rig.phases;
  rig_state(&rig, plant->vref_v, i_from_a, i_from_a);
  plant_set_load(&rig.plant, i_to_a, edge_s);

  /* no action before the takeover: the old steady duty, spread over the ticks */
  duty = (plant->vref_v + dcr_ohm * i_each) / plant->vin_v;
  for (long long n = 0; n < delay; n++) {
    int high;
    acc += duty;
    high = acc >= 1.0;
    if (high) acc -= 1.0;
    rig_step(&rig, high);
    track(&tr, &rig, band_v);
  }
  return ideal_sequence(&rig, plant, band_v, &tr, out);
}

/* Steady ripple of one phase about its average at a carrier position */
static double rig_ripple(const ideal_rig_t *rig, int k, double duty) {
  double swing = (rig->plant.vin_v - rig->vref_v) / rig->plant.l_h[k] * duty * rig->period * TICK_S;
  double edge = duty * rig->period;
  double q = rig->position[k];
  if (q < edge) return swing * (q / edge - 0.5);
  return swing * (0.5 - (q - edge) / (rig->period - edge));
}

int model_ideal_step_carriers(const model_cbs_plant_t *plant, double dcr_ohm, double i_from_a,
                              double i_to_a, double edge_s, double delay_s, double band_v,
                              int period_ticks, const int *positions, model_ideal_t *out) {
  ideal_rig_t rig;
  ideal_track_t tr = {0.0, -1, 0};
  long long delay = (long long)floor(delay_s / TICK_S + 0.5);
  double i_each, duty, isum = 0.0;

  if (period_ticks <= 0)
    return model_ideal_step(plant, dcr_ohm, i_from_a, i_to_a, edge_s, delay_s, band_v, out);
  memset(out, 0, sizeof(*out));
  rig_setup(&rig, plant, dcr_ohm);
  rig.period = period_ticks;
  for (int k = 0; k < rig.phases; k++) {
    int position = positions[k] % period_ticks;
    rig.position[k] = position < 0 ? position + period_ticks : position;
  }
  i_each = i_from_a / rig.phases;
  duty = (plant->vref_v + dcr_ohm * i_each) / plant->vin_v;

  /* steady state on the carriers before the step */
  rig_state(&rig, plant->vref_v, i_from_a, i_from_a);
  for (int k = 0; k < rig.phases; k++) {
    rig.plant.i_a[k] = i_each + rig_ripple(&rig, k, duty);
    isum += rig.plant.i_a[k];
  }
  rig.plant.vout_v = rig.plant.vc_v + rig.plant.esr_ohm * (isum - i_from_a);
  plant_set_load(&rig.plant, i_to_a, edge_s);

  /* no action before the takeover */
  for (long long n = 0; n < delay; n++) {
    rig_step_word(&rig, rig_carrier_word(&rig, duty));
    track(&tr, &rig, band_v);
  }
  return ideal_sequence(&rig, plant, band_v, &tr, out);
}

int model_ideal_from(const model_cbs_plant_t *plant, double dcr_ohm, double vc_v,
                     double isum_a, double iload_a, double band_v, model_ideal_t *out) {
  ideal_rig_t rig;
  ideal_track_t tr = {0.0, -1, 0};
  memset(out, 0, sizeof(*out));
  rig_setup(&rig, plant, dcr_ohm);
  rig_state(&rig, vc_v, isum_a, iload_a);
  return ideal_sequence(&rig, plant, band_v, &tr, out);
}
