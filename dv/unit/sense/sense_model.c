#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NUM_PHASES 8
#define NUM_CHANS 10
#define CHAN_VOUT 8
#define CHAN_VIN 9
#define WIN_LEN 7
#define RING 64
#define VALID_HIST 16
#define I_ZERO 427
#define I_TOP 1023

#define I_BIAS 1024
#define I_ENTRY_TOP 4095
#define DRIFT_MOD 16384
#define MOVE_MOD (1LL << 26)

#define WHY_RANGE 1
#define WHY_STUCK 2
#define WHY_MISSING 4
#define WHY_OUTLIER 8

typedef struct {
  /* settings */
  int lo, hi, stuck, timeout, k, floor, tol, persist, is_current;
  /* history, [0] newest, biased and moved to the newest sample's time */
  int win[WIN_LEN];
  int fill;
  int run;
  int last_code;
  /* expected movement */
  int64_t drift;
  int last_drift;
  /* pending sample */
  int pend, pend_code, pend_why, pend_far, pend_dist, pend_centre;
  int64_t pend_abs;
  int64_t pend_drift;               /* S at the strobe */
  int64_t pend_phase_s[NUM_PHASES]; /* every phase's S at a voltage strobe */
  int64_t last_strobe;
  int count;
} chan_t;

typedef struct {
  int beat, ok, why, code, ts;
} beat_t;

typedef struct {
  beat_t chan[NUM_CHANS];
  int over;
  int count_event[NUM_CHANS]; /* 0 none, 1 suspect, 2 valid */
  int isum_beat, isum_ok, isum_amps, isum_ts;
} expect_t;

typedef struct {
  int carry, gate_high, slope_up, slope_down;
} context_t;

typedef struct {
  int64_t cycle;
  int amps;
  int64_t ts_abs;
  int64_t drift; /* S at the strobe */
} valid_t;

static chan_t chans[NUM_CHANS];
static expect_t ring[RING];
static context_t context[RING];
static valid_t valid[NUM_PHASES][VALID_HIST];
static int valid_count[NUM_PHASES];
static int over_last[NUM_PHASES];
static int count_due[NUM_CHANS]; /* count event of the clock, applied with its inputs */
static int oc_limit, isum_age;
static int64_t now_abs;
static int in_reset = 1;

/* inputs of the phase channels for the coming cycle */
static int phase_stb[NUM_PHASES], phase_code[NUM_PHASES];
static int phase_gate[NUM_PHASES], phase_carry[NUM_PHASES];

static expect_t *slot_of(int64_t cycle) { return &ring[cycle % RING]; }

static int abs_int(int x) { return x < 0 ? -x : x; }

static int64_t floor_div(int64_t num, int64_t den) {
  int64_t q = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
  return q;
}

static int64_t clamp64(int64_t x, int64_t lo, int64_t hi) {
  return x < lo ? lo : (x > hi ? hi : x);
}

/* 4th smallest of seven */
static int middle_of(const int *values) {
  int sorted[WIN_LEN];
  memcpy(sorted, values, sizeof sorted);
  for (int i = 1; i < WIN_LEN; i++) {
    int v = sorted[i], j = i - 1;
    while (j >= 0 && sorted[j] > v) {
      sorted[j + 1] = sorted[j];
      j--;
    }
    sorted[j + 1] = v;
  }
  return sorted[WIN_LEN / 2];
}

static void reset_all(int64_t cycle) {
  for (int c = 0; c < NUM_CHANS; c++) {
    chan_t *ch = &chans[c];
    memset(ch->win, 0, sizeof ch->win);
    ch->fill = 0;
    ch->run = 0;
    ch->drift = 0;
    ch->last_drift = 0;
    ch->pend = 0;
    ch->count = 0;
    ch->last_strobe = cycle;
  }
  memset(ring, 0, sizeof ring);
  memset(valid_count, 0, sizeof valid_count);
  memset(over_last, 0, sizeof over_last);
  memset(count_due, 0, sizeof count_due);
  now_abs = 0;
}

void sm_init(void) {
  memset(chans, 0, sizeof chans);
  memset(context, 0, sizeof context);
  for (int c = 0; c < NUM_CHANS; c++) chans[c].is_current = c < NUM_PHASES;
  reset_all(0);
  in_reset = 1;
}

void sm_config_chan(int c, int lo, int hi, int stuck, int timeout, int k, int floor_v, int tol,
                    int persist) {
  chan_t *ch = &chans[c];
  ch->lo = lo;
  ch->hi = hi;
  ch->stuck = stuck;
  ch->timeout = timeout;
  ch->k = k;
  ch->floor = floor_v;
  ch->tol = tol;
  ch->persist = persist;
}

void sm_config_misc(int oc, int age) {
  oc_limit = oc;
  isum_age = age;
}

void sm_phase_in(int p, int stb, int code, int gate_high, int carry) {
  phase_stb[p] = stb;
  phase_code[p] = code;
  phase_gate[p] = gate_high;
  phase_carry[p] = carry;
}

static int in_range(const chan_t *ch, int code) {
  if (code < ch->lo || code > ch->hi) return 0;
  if (ch->is_current && (code == 0 || code == I_TOP)) return 0;
  return 1;
}

/* also keeps the window's centre and the signed distance from it, 0 with the
   test off */
static int hampel_fails(chan_t *ch, int x, int delta) {
  int dev[WIN_LEN];
  ch->pend_dist = 0;
  ch->pend_centre = 0;
  if (ch->fill < WIN_LEN) return 0;
  int median = middle_of(ch->win);
  for (int i = 0; i < WIN_LEN; i++) dev[i] = abs_int(ch->win[i] - median);
  int mad = middle_of(dev);
  if (mad < ch->floor) mad = ch->floor;
  int bias = ch->is_current ? I_BIAS : 0;
  ch->pend_centre = median + delta - bias;
  ch->pend_dist = x - ch->pend_centre;
  return 16L * abs_int(ch->pend_dist) > (long)ch->k * mad;
}

/* integer part of the drift, modulo 2^14 */
static int drift_int(const chan_t *ch) {
  int64_t whole = floor_div(ch->drift, 4096);
  return (int)(((whole % DRIFT_MOD) + DRIFT_MOD) % DRIFT_MOD);
}

static void issue(int c, int64_t at, int why) {
  chan_t *ch = &chans[c];
  expect_t *e = slot_of(at);
  e->chan[c].beat = 1;
  e->chan[c].ok = why == 0;
  e->chan[c].why = why;
  e->chan[c].code = ch->is_current ? ch->pend_code - I_ZERO : ch->pend_code;
  e->chan[c].ts = (int)(ch->pend_abs & 0xffff);
  e->count_event[c] = why == 0 ? 2 : 1;
  if (ch->is_current && why == 0) {
    valid_t *v = &valid[c][valid_count[c] % VALID_HIST];
    v->cycle = at;
    v->amps = ch->pend_code - I_ZERO;
    v->ts_abs = ch->pend_abs;
    v->drift = ch->pend_drift;
    valid_count[c]++;
  }
}

/* latest valid beat of phase p issued by the given cycle */
static const valid_t *latest_valid(int p, int64_t by) {
  int n = valid_count[p] < VALID_HIST ? valid_count[p] : VALID_HIST;
  for (int i = 1; i <= n; i++) {
    const valid_t *v = &valid[p][(valid_count[p] - i) % VALID_HIST];
    if (v->cycle <= by) return v;
  }
  return 0;
}

/* Each phase sample moves to the voltage strobe by its integral S between the
   two strobes, taken modulo 2^26 as a signed number. */
static void sum_for(int64_t beat_at, int64_t tv_abs, const int64_t *phase_s) {
  const context_t *ctx = &context[(beat_at - 5) % RING];
  int64_t sum = 0;
  int ok = 1;
  for (int p = 0; p < NUM_PHASES; p++) {
    if (!((ctx->carry >> p) & 1)) continue;
    const valid_t *v = latest_valid(p, beat_at - 6);
    if (!v) {
      ok = 0;
      continue;
    }
    int64_t age = tv_abs - v->ts_abs;
    if (age > isum_age) ok = 0;
    int64_t move = ((phase_s[p] - v->drift) % MOVE_MOD + MOVE_MOD) % MOVE_MOD;
    if (move >= MOVE_MOD / 2) move -= MOVE_MOD;
    int64_t advanced = v->amps + floor_div(move + 2048, 4096);
    sum += clamp64(advanced, -2048, 2047);
  }
  expect_t *e = slot_of(beat_at);
  e->isum_beat = 1;
  e->isum_ok = ok;
  e->isum_amps = (int)sum;
  e->isum_ts = (int)(tv_abs & 0xffff);
}

/* persistence: a phase out of the sum is held at zero, and its suspect
   samples count only while it is carried and the phases switch */
static void count_chan(int c, int live, int clear) {
  chan_t *ch = &chans[c];
  if (clear || count_due[c] == 2) {
    ch->count = 0;
  } else if (count_due[c] == 1 && live && ch->count < 255) {
    ch->count++;
  }
  count_due[c] = 0;
}

static void step_chan(int c, int64_t cycle, int stb, int code, int switching) {
  chan_t *ch = &chans[c];
  if (stb) {
    int range_ok = in_range(ch, code);
    int delta = 0;
    if (ch->is_current) {
      int now_drift = drift_int(ch);
      delta = now_drift - ch->last_drift;
      if (delta >= DRIFT_MOD / 2) delta -= DRIFT_MOD;
      if (delta < -DRIFT_MOD / 2) delta += DRIFT_MOD;
      if (delta > 2047) delta = 2047;
      if (delta < -2048) delta = -2048;
      ch->last_drift = now_drift;
    }
    if (ch->pend) {
      int why = ch->pend_why;
      int step = code - ch->pend_code - delta;
      int allowed = ch->tol;
      if ((step < 0) == (ch->pend_dist < 0)) allowed += abs_int(ch->pend_dist);
      int side = code - ch->pend_centre - delta;
      int same_side = (side < 0) == (ch->pend_dist < 0) && 2 * abs_int(side) >= abs_int(ch->pend_dist);
      int confirm = range_ok && same_side && abs_int(step) <= allowed;
      if (ch->pend_far && !confirm) why |= WHY_OUTLIER;
      if (c == CHAN_VOUT) sum_for(cycle + 2, ch->pend_abs, ch->pend_phase_s);
      issue(c, cycle + 2, why);
    }
    if (switching && ch->fill > 0 && code == ch->last_code) {
      if (ch->run < 65535) ch->run++;
    } else {
      ch->run = 0;
    }
    ch->pend = 1;
    ch->pend_code = code;
    ch->pend_abs = now_abs;
    ch->pend_drift = ch->drift;
    if (c == CHAN_VOUT)
      for (int p = 0; p < NUM_PHASES; p++) ch->pend_phase_s[p] = chans[p].drift;
    ch->pend_why = (range_ok ? 0 : WHY_RANGE) | ((ch->stuck && ch->run >= ch->stuck) ? WHY_STUCK : 0);
    ch->pend_far = hampel_fails(ch, code, delta);
    for (int i = WIN_LEN - 1; i > 0; i--) {
      int moved = ch->win[i - 1] + delta;
      ch->win[i] = moved < 0 ? 0 : (moved > I_ENTRY_TOP ? I_ENTRY_TOP : moved);
    }
    ch->win[0] = code + (ch->is_current ? I_BIAS : 0);
    ch->last_code = code;
    if (ch->fill < WIN_LEN) ch->fill++;
    ch->last_strobe = cycle;
  } else if (ch->timeout && (cycle - ch->last_strobe) % ch->timeout == 0) {
    if (ch->pend) {
      int why = ch->pend_why | WHY_MISSING;
      if (ch->pend_far) why |= WHY_OUTLIER;
      if (c == CHAN_VOUT) sum_for(cycle + 2, ch->pend_abs, ch->pend_phase_s);
      issue(c, cycle + 2, why);
      ch->pend = 0;
    } else {
      slot_of(cycle + 2)->count_event[c] = 1;
    }
  }
}

void sm_cycle(int cycle32, int rst_n, int vout_stb, int vout_code, int vin_stb, int vin_code,
              int switching, int slope_up, int slope_down) {
  int64_t cycle = cycle32;
  context_t *ctx = &context[cycle % RING];
  ctx->carry = 0;
  ctx->gate_high = 0;
  for (int p = 0; p < NUM_PHASES; p++) {
    ctx->carry |= phase_carry[p] << p;
    ctx->gate_high |= phase_gate[p] << p;
  }
  ctx->slope_up = slope_up;
  ctx->slope_down = slope_down;

  if (!rst_n) {
    reset_all(cycle);
    in_reset = 1;
    return;
  }
  in_reset = 0;

  for (int c = 0; c < NUM_CHANS; c++) {
    if (c < NUM_PHASES) {
      count_chan(c, switching && phase_carry[c], !phase_carry[c]);
    } else {
      count_chan(c, 1, 0);
    }
  }

  for (int p = 0; p < NUM_PHASES; p++) {
    step_chan(p, cycle, phase_stb[p], phase_code[p], switching && phase_carry[p]);
    if (phase_stb[p]) {
      int over_now = phase_code[p] > oc_limit || phase_code[p] == I_TOP;
      if (over_now && over_last[p]) slot_of(cycle + 2)->over |= 1 << p;
      over_last[p] = over_now;
    }
  }
  step_chan(CHAN_VOUT, cycle, vout_stb, vout_code, switching);
  step_chan(CHAN_VIN, cycle, vin_stb, vin_code, switching);
  for (int p = 0; p < NUM_PHASES; p++) {
    if (switching && phase_carry[p]) {
      chans[p].drift += phase_gate[p] ? slope_up : -(int64_t)slope_down;
    }
  }
  now_abs++;
}

void sm_expect_chan(int cycle32, int c, int *beat, int *ok, int *why, int *code, int *ts) {
  const beat_t *b = &slot_of(cycle32)->chan[c];
  *beat = b->beat;
  *ok = b->ok;
  *why = b->why;
  *code = b->code;
  *ts = b->ts;
}

/* Call once per cycle, after the channel expectations of that cycle. */
void sm_expect_misc(int cycle32, int *over, int *fault, int *now, int *isum_beat, int *isum_ok,
                    int *isum_amps, int *isum_ts) {
  expect_t *e = slot_of(cycle32);
  int mask = 0;
  for (int c = 0; c < NUM_CHANS; c++) {
    const chan_t *ch = &chans[c];
    if (ch->persist && ch->count >= ch->persist) mask |= 1 << c;
  }
  *over = e->over;
  *fault = mask;
  *now = (int)(now_abs & 0xffff);
  *isum_beat = e->isum_beat;
  *isum_ok = e->isum_ok;
  *isum_amps = e->isum_amps;
  *isum_ts = e->isum_ts;

  for (int c = 0; c < NUM_CHANS; c++) count_due[c] = e->count_event[c];
  memset(e, 0, sizeof *e);
}

#ifdef __cplusplus
}
#endif
