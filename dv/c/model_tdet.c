#include "model_tdet.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/ag_regs.h"

#define TDET_WIN_MAX 8
#define TDET_FIT_MAX (2 * TDET_WIN_MAX)
#define TDET_HIST 6
#define TDET_COURSE 9
#define TDET_TS_MASK 0xffff
#define TDET_SLOPE_MAX 32767
#define TDET_ISUM_MAX 16383
#define TDET_QUOT_MAX 32767
#define TDET_CHK_DELAY 3

typedef long long i64;
typedef __int128 i128;

/* STATE */
static model_tdet_cfg_t cfg;
static model_tdet_terms_t terms;

static struct {
  /* slope window, newest first, and the slopes of the last two windows */
  int code[TDET_WIN_MAX];
  int ts[TDET_WIN_MAX];
  int count;
  int slope_late[2];
  double exact_late[2];

  /* pair and arming */
  int prev_valid;
  int prev_dev;
  int prev_ts;
  int armed;
  int band_run;
  int run_prev;

  /* reference following, and the output's course: codes of the valid samples
     before this one, newest first */
  int vref_last;
  int follow;
  int follow_run;
  int course_hist[TDET_COURSE];
  int course_fill;

  /* observer */
  int vc_set;
  i64 v_c; /* Q12.8 */
  int last_ts;
  int i_load;
  int hist[TDET_HIST];
  int dev_hist[TDET_HIST];

  /* last trip */
  int dir_up;
  int trip_ts;
  int i_base;
  int di_cur;
  int dev_base;

  /* false-trip check */
  int ft_check;     /* the next beat is the checked one */
  int ft_pair[2];   /* deviations of the pair, first and second */
  int ft_base;      /* their pre-trip level, zero when they were taken from the course */
  int ft_follow;    /* the trip judged its pair against the course */
  int ft_course;    /* the course at the checked sample */
  int ft_keep;      /* the false trip's open event takes the next trip */
  int ft_dir;       /* direction of the false trip */
  int ft_purge;     /* the pair leaves the window at the next valid sample */
  int ft_after;     /* valid samples since the checked sample, -1 when none */
  int ft_i_base;
  int ft_dev_base;
  int last_false;

  /* capacitor fit */
  int fit_on;
  int fit_n;
  int fit_w; /* W of the trip that started the fit */
  int fit_trip_ts;
  int fit_i_base;
  int fit_di_cur;
  int fit_first_ts;
  int fit_first_code;
  int fit_last_ts;
  int fit_last_isum;
  i64 fit_sum; /* S */
  i64 fit_t[TDET_FIT_MAX];
  i64 fit_z[TDET_FIT_MAX];
  int fit_i_load[2]; /* observer at the first two samples of the fit */
  int fit_returned;  /* the fit took a sample that jumped back by the trip's step */
  int back_wait;     /* valid samples until that return is confirmed */
  int back_jump;     /* the change of that return */

  /* chk waiting for its beat */
  int chk_pending;
  int chk_wait;
  int chk_di_cap;
  int chk_di_fit;
  int last_di_fit; /* di_fit of the latest chk */

  /* second step */
  int sec_run;
  int sec_sign;
  int sec_fit_n;      /* samples of the fit in the running count */
  int sec_hold_start; /* from a trip that starts a fit through the fit's second sample */
  int sec_hold_split; /* observer away from the trip's di_cur, through chk */
  int sec_hold_chk;   /* from the sample after the fit's last through the chk beat */
  int sec_hold_fault; /* after a chk with plaus_fault, until a trip starts a fit */
  int fit_lean;       /* side of the working current the fit's latest sample leaned to */
} st;

static int ts_diff(int newer, int older) { return (newer - older) & TDET_TS_MASK; }

static int window_size(int window) {
  if (window < 4) return 4;
  if (window > 8) return 8;
  return window;
}

static i64 floor_div(i128 num, i128 den) {
  i128 q = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
  return (i64)q;
}

static int sat(i64 value, int max) {
  if (value > max) return max;
  if (value < -max - 1) return -max - 1;
  return (int)value;
}

void model_tdet_init(void) {
  memset(&st, 0, sizeof(st));
  st.armed = 1;
  st.ft_after = -1;
  st.course_fill = 1;
}

void model_tdet_config(const model_tdet_cfg_t *config) { cfg = *config; }

void model_tdet_fit_window(int window) { cfg.fit_window = window; }

void model_tdet_false_band(int band) { cfg.false_band = band; }

void model_tdet_terms(const model_tdet_terms_t *plant) { terms = *plant; }

void model_tdet_plant_terms(double c_uf, double esr_uohm, model_tdet_terms_t *plant) {
  i64 c16 = (i64)floor(c_uf * 16.0);
  i64 esr = (i64)floor(esr_uohm);
  i64 product = esr * c16;
  int shift = 0;
  while ((product >> shift) >= (1LL << 24)) shift++;
  plant->c_gain = 256 * c16 / 9;
  plant->esr_gain = 24576 * esr / 125;
  plant->inv_esr = esr > 0 ? 16000LL * 4096 / (3 * esr) : (1LL << 20) - 1;
  plant->inv_tau = (product >> shift) > 0 ? (375LL << (35 - shift)) / (product >> shift) : (1LL << 24) - 1;
}

/* LEAST SQUARES, in integers: N = W sum(t y) - sum(t) sum(y), D = W sum(t^2) - sum(t)^2 */
static void fit_sums(const i64 *t, const i64 *y, int n, i128 *num, i128 *den) {
  i128 st_ = 0, sy = 0, sty = 0, stt = 0;
  for (int i = 0; i < n; i++) {
    st_ += t[i];
    sy += y[i];
    sty += (i128)t[i] * y[i];
    stt += (i128)t[i] * t[i];
  }
  *num = (i128)n * sty - st_ * sy;
  *den = (i128)n * stt - st_ * st_;
}

/* di_fit from the observer at the fit's first two samples */
static int fit_di_fit(void) {
  return sat(floor_div((i64)st.fit_i_load[0] + st.fit_i_load[1], 2) - st.fit_i_base, TDET_ISUM_MAX);
}

static int sign_of(int value) { return value > 0 ? 1 : (value < 0 ? -1 : 0); }

/* BEAT */
void model_tdet_beat(const model_tdet_in_t *in, model_tdet_out_t *out) {
  memset(out, 0, sizeof(*out));
  out->ok = in->ok;

  int run_rise = in->run && !st.run_prev;
  st.run_prev = in->run;
  if (run_rise) {
    st.armed = 1;
    st.band_run = 0;
    st.vc_set = 0;
    st.ft_keep = 0;
  }
  if (!in->event_open) st.sec_run = 0;

  if (!in->ok) {
    st.prev_valid = 0;
    st.ft_check = 0;
    st.last_false = 0;
    return;
  }

  int dev = in->vref - in->code;
  out->dev = dev;

  /* WINDOW */
  for (int i = TDET_WIN_MAX - 1; i > 0; i--) {
    st.code[i] = st.code[i - 1];
    st.ts[i] = st.ts[i - 1];
  }
  st.code[0] = in->code;
  st.ts[0] = in->ts;
  if (st.count < TDET_WIN_MAX) st.count++;

  int w = window_size(cfg.window);
  int win_ok = st.count >= w && ts_diff(st.ts[0], st.ts[w - 1]) <= 16 * w;
  i128 num = 0, den = 1;
  int slope = 0;
  double slope_exact = 0.0;
  if (win_ok) {
    i64 t[TDET_WIN_MAX], y[TDET_WIN_MAX];
    for (int i = 0; i < w; i++) {
      t[i] = ts_diff(st.ts[i], st.ts[w - 1]);
      y[i] = st.code[i];
    }
    fit_sums(t, y, w, &num, &den);
    slope = sat(floor_div(2048 * num + den, 2 * den), TDET_SLOPE_MAX);
    slope_exact = 1024.0 * (double)num / (double)den;
  }
  /* The pair of a false trip takes the checked sample's code once this
     sample's slope is formed. */
  if (st.ft_purge) {
    st.code[2] = st.code[1];
    st.code[3] = st.code[1];
    st.ft_purge = 0;
  }
  out->win_ok = win_ok;
  out->slope = st.slope_late[1];
  out->slope_exact = st.exact_late[1];
  st.slope_late[1] = st.slope_late[0];
  st.exact_late[1] = st.exact_late[0];
  st.slope_late[0] = slope;
  st.exact_late[0] = slope_exact;

  /* OBSERVER */
  if (!st.vc_set) {
    st.v_c = 256LL * in->code;
    st.vc_set = 1;
    if (in->isum_ok) st.i_load = sat(in->isum, TDET_ISUM_MAX);
  } else {
    i64 e = 256LL * in->code - st.v_c;
    if (in->isum_ok)
      st.i_load = sat(in->isum - floor_div((i128)e * terms.inv_esr + (1 << 19), 1 << 20),
                      TDET_ISUM_MAX);
    i64 a = (i64)ts_diff(in->ts, st.last_ts) * terms.inv_tau;
    if (a > (1LL << 28)) a = 1LL << 28;
    st.v_c += floor_div((i128)e * a + (1LL << 27), 1LL << 28);
  }
  st.last_ts = in->ts;
  for (int i = TDET_HIST - 1; i > 0; i--) st.hist[i] = st.hist[i - 1];
  st.hist[0] = st.i_load;
  for (int i = TDET_HIST - 1; i > 0; i--) st.dev_hist[i] = st.dev_hist[i - 1];
  st.dev_hist[0] = dev;
  out->i_load = st.i_load;

  /* FALSE TRIP, on the first beat after a trip that starts a fit */
  int false_trip = 0;
  if (st.ft_check) {
    int band = cfg.false_band;
    int toward = st.dir_up ? 1 : -1;
    /* twice the pair's mean jump from its level */
    int jump2 = toward * (st.ft_pair[0] + st.ft_pair[1] - 2 * st.ft_base);
    int gap = toward * (st.ft_follow ? st.ft_course - in->code : dev - st.ft_base);
    /* back by half the jump toward the trip, and no further than the whole
       jump against it */
    if (band > 0 && jump2 >= 4 * band && gap <= jump2 / 4 && gap >= -(jump2 / 2)) false_trip = 1;
    st.ft_check = 0;
  }
  if (st.ft_after >= 0) st.ft_after++;
  if (false_trip) {
    st.ft_after = 0;
    st.ft_i_base = st.i_base;
    st.ft_dev_base = st.dev_base;
    st.ft_purge = 1;
  } else if (st.ft_after > 5) {
    st.ft_after = -1;
  }

  /* SECOND STEP */
  /* Whether the sample enters the fit, unless a second step ends the fit on it.
     Between the fit's last sample and chk only a count that holds two samples
     of the fit goes on. */
  int second = 0;
  int fit_take = st.fit_on && in->isum_ok && ts_diff(in->ts, st.fit_trip_ts) <= 32 * st.fit_w;
  if (false_trip) {
    st.sec_hold_fault = 1;
    st.sec_hold_start = 0;
    st.sec_hold_split = 0;
    st.sec_hold_chk = 0;
    st.chk_pending = 0;
    st.fit_on = 0;
  }
  int sec_hold = st.sec_hold_fault || st.sec_hold_start || st.sec_hold_split ||
                 (st.sec_hold_chk && (st.sec_run == 0 || st.sec_fit_n < 2));
  if (sec_hold) st.sec_run = 0;
  if (in->event_open && in->isum_ok) {
    int diff = st.i_load - in->i_work;
    int sign = diff > 0 ? 1 : -1;
    int goes_on = st.sec_run > 0 && sign == st.sec_sign;
    if (sec_hold) {
      out->second_held = 1;
    } else if (abs(diff) <= cfg.second_step) {
      st.sec_run = 0;
    } else if (st.sec_hold_chk && !goes_on) {
      st.sec_run = 0;
      out->second_held = 1;
    } else {
      if (goes_on) {
        st.sec_run++;
        st.sec_fit_n += fit_take;
      } else {
        st.sec_run = 1;
        st.sec_sign = sign;
        st.sec_fit_n = fit_take;
      }
      if (st.sec_run >= (cfg.second_count < 1 ? 1 : cfg.second_count)) {
        second = 1;
        st.sec_run = 0;
      }
    }
  }

  /* REFERENCE FOLLOWING */
  /* While it follows, each sample of the pair is judged by its distance from
     the line through the mean codes of the four valid samples before the pair
     and of the four before those, and the low threshold needs no slope. */
  int moved = in->vref != st.vref_last;
  int follow = st.follow || moved;
  st.vref_last = in->vref;
  if (moved) {
    st.follow = 1;
    st.follow_run = 0;
  } else if (st.follow) {
    if (abs(dev) <= cfg.band) {
      st.follow_run++;
      if (st.follow_run >= cfg.count) st.follow = 0;
    } else {
      st.follow_run = 0;
    }
  }
  i64 near = 0, far = 0;
  for (int i = 1; i <= 4; i++) {
    near += st.course_hist[i];
    far += st.course_hist[i + 4];
  }
  int course_first = (int)floor_div(13 * near - 5 * far, 32);
  int course_second = (int)floor_div(15 * near - 7 * far, 32);
  int rel = follow ? course_second - in->code : dev;
  int rel_prev = follow ? course_first - st.course_hist[0] : st.prev_dev;

  /* TRIP */
  int trip = 0;
  if (st.prev_valid && st.armed && in->run && sign_of(rel) != 0 &&
      sign_of(rel) == sign_of(rel_prev)) {
    int mag = abs(rel), prev_mag = abs(rel_prev);
    int slope_min = cfg.slope_min < 0 ? 0 : cfg.slope_min;
    i128 bound = (i128)(2 * slope_min - 1) * den;
    if (mag >= cfg.th_high && prev_mag >= cfg.th_high) trip = 1;
    if (mag >= cfg.th_low && prev_mag >= cfg.th_low) {
      if (follow) trip = 1;
      if (win_ok && rel > 0 && 2048 * num + bound < 0) trip = 1;
      if (win_ok && rel < 0 && 2048 * num >= bound) trip = 1;
    }
  }
  /* Inside a false trip's open event a pair against its direction is a trip
     only when its di_cur, unsaturated, passes the second-step size that way,
     because the false trip's provisional and its removal move the output that
     way with no load change. */
  if (trip && st.ft_keep && in->event_open && (rel > 0) != st.ft_dir) {
    int base_used = (st.ft_after >= 2 && st.ft_after <= 5)
                        ? st.ft_i_base
                        : (int)floor_div((i64)st.hist[2] + st.hist[3] + st.hist[4] + st.hist[5], 4);
    i64 moved = floor_div((i64)st.hist[0] + st.hist[1], 2) - base_used;
    if (rel > 0 ? moved <= cfg.second_step : moved >= -cfg.second_step) trip = 0;
  }
  if (false_trip) {
    st.armed = 1;
    st.band_run = 0;
    st.ft_keep = 1;
    st.ft_dir = st.dir_up;
  }
  /* After a false trip its event takes the next trip of either direction */
  int take = trip && st.ft_keep;
  if (trip) {
    st.dir_up = rel > 0;
    st.trip_ts = st.prev_ts;
    /* A pair that begins one to four valid samples after a false trip's
       checked sample takes the false trip's baselines. */
    if (st.ft_after >= 2 && st.ft_after <= 5) {
      st.i_base = st.ft_i_base;
      st.dev_base = st.ft_dev_base;
    } else {
      st.i_base = (int)floor_div((i64)st.hist[2] + st.hist[3] + st.hist[4] + st.hist[5], 4);
      st.dev_base =
          (int)floor_div((i64)st.dev_hist[2] + st.dev_hist[3] + st.dev_hist[4] + st.dev_hist[5], 4);
    }
    st.di_cur = sat(floor_div((i64)st.hist[0] + st.hist[1], 2) - st.i_base, TDET_ISUM_MAX);
    st.armed = 0;
    st.ft_keep = 0;
    st.band_run = 0;
  } else if (!st.armed) {
    if (abs(dev) <= cfg.band) {
      st.band_run++;
      if (st.band_run >= cfg.count) st.armed = 1;
    } else {
      st.band_run = 0;
    }
  }
  /* A trip inside an open event is left to the sequencer, which ignores it
     unless it takes a false trip's event over. */
  int fit_trip = trip && (!in->event_open || take);
  out->trip = trip;
  out->dir_up = st.dir_up;
  out->trip_ts = st.trip_ts;
  out->i_base = st.i_base;
  out->di_cur = st.di_cur;
  out->dev_base = st.dev_base;
  out->false_trip = false_trip;
  st.last_false = false_trip;
  if (fit_trip && cfg.false_band > 0) {
    st.ft_check = 1;
    st.ft_pair[0] = rel_prev;
    st.ft_pair[1] = rel;
    st.ft_base = follow ? 0 : st.dev_base;
    st.ft_follow = follow;
    st.ft_course = (int)floor_div(17 * near - 9 * far, 32);
  }

  /* CHK, three valid samples after the fit's last */
  if (fit_trip || second) {
    st.chk_pending = 0;
    st.sec_hold_chk = 0;
    st.sec_hold_split = 0;
    st.sec_hold_start = 0;
  }
  if (fit_trip) {
    st.sec_hold_start = 1;
    st.sec_hold_fault = 0;
  }
  if (st.chk_pending && --st.chk_wait == 0) {
    st.chk_pending = 0;
    st.sec_hold_chk = 0;
    st.sec_hold_split = 0;
    int larger = abs(st.chk_di_cap) > abs(st.chk_di_fit) ? abs(st.chk_di_cap) : abs(st.chk_di_fit);
    int allowed = cfg.plaus_abs + (int)floor_div((i64)cfg.plaus_rel * larger, 256);
    out->chk = 1;
    out->di_cap = st.chk_di_cap;
    st.last_di_fit = st.chk_di_fit;
    out->plaus_margin = abs(st.chk_di_cap - st.chk_di_fit) - allowed;
    out->plaus_fault = out->plaus_margin > 0;
    if (out->plaus_fault && (st.fit_returned || st.back_wait > 0)) out->di_cap = 0;
    if (out->plaus_fault) st.sec_hold_fault = 1;
  }

  /* RETURN */
  /* An equal outlier pair jumps back within two valid samples, so a return
     waits two valid samples for a change that cancels it. */
  int back = st.i_load - st.hist[1];
  int back_margin =
      cfg.plaus_abs + (int)floor_div((i64)cfg.plaus_rel * abs(st.fit_di_cur), 256);
  int back_large = abs(back) >= back_margin;
  int back_open = st.back_wait > 0;
  if (fit_trip) {
    st.back_wait = 0;
  } else if (back_open) {
    if (back_large && abs(back + st.back_jump) <= back_margin) {
      st.back_wait = 0;
    } else if (--st.back_wait == 0) {
      st.fit_returned = 1;
    }
  }

  /* CAPACITOR FIT */
  i64 tau_esr = (i64)floor_div((i128)terms.c_gain * terms.esr_gain, 1 << 20);
  if (second || fit_trip) st.fit_on = 0;
  if (st.fit_on && in->isum_ok) {
    if (ts_diff(in->ts, st.fit_trip_ts) > 32 * st.fit_w) {
      st.fit_on = 0;
      st.sec_hold_start = 0;
      st.sec_hold_split = 0;
    } else {
      if (st.fit_n == 0) {
        st.fit_first_ts = in->ts;
        st.fit_first_code = in->code;
      } else {
        st.fit_sum += (i64)(st.fit_last_isum + in->isum) * ts_diff(in->ts, st.fit_last_ts);
      }
      if (st.fit_n < 2) st.fit_i_load[st.fit_n] = st.i_load;

      if (!back_open && back_large && abs(back + st.fit_di_cur) <= back_margin) {
        st.back_wait = 2;
        st.back_jump = back;
      }
      st.fit_last_ts = in->ts;
      st.fit_last_isum = in->isum;
      st.fit_t[st.fit_n] = ts_diff(in->ts, st.fit_first_ts);
      st.fit_z[st.fit_n] = terms.c_gain * (in->code - st.fit_first_code) - tau_esr * in->isum -
                           128 * st.fit_sum;
      st.fit_n++;

      /* The fit's second sample ends the hold that began at the trip. The
         observer is looked at again on the fit's W-th sample when no count
         runs there, because it drifts over the fit on a wrong plant. */
      int doubt_step = (int)floor_div(cfg.second_step, 2);
      if (st.fit_n == 2) {
        st.sec_hold_start = 0;
        if (abs(fit_di_fit() - st.fit_di_cur) > doubt_step) st.sec_hold_split = 1;
        if (in->event_open && abs(st.fit_i_base + fit_di_fit() - in->i_work) > doubt_step)
          st.sec_hold_split = 1;
      }
      if (st.fit_n == st.fit_w && st.sec_run == 0) {
        int di_half = sat((i64)st.i_load - st.fit_i_base, TDET_ISUM_MAX);
        if (abs(di_half - st.fit_di_cur) > doubt_step) st.sec_hold_split = 1;
      }

      /* A drift leans past half the step on two fit samples in a row before
         it leaves by the whole step, where a load step crosses that band
         within one sample. */
      int work_gap = st.i_load - in->i_work;
      int lean = 0;
      if (in->event_open && work_gap > doubt_step) lean = 1;
      if (in->event_open && work_gap < -doubt_step) lean = -1;
      if (st.fit_n >= 3 && lean != 0 && lean == st.fit_lean && abs(work_gap) <= cfg.second_step)
        st.sec_hold_split = 1;
      st.fit_lean = lean;
    }
  }

  /* The fit starts on the first valid sample after the trip sample and takes
     2 W samples, with the W of its trip. */
  if (fit_trip) {
    st.fit_on = 1;
    st.fit_n = 0;
    st.fit_w = window_size(cfg.fit_window);
    st.fit_sum = 0;
    st.fit_trip_ts = st.prev_ts;
    st.fit_i_base = st.i_base;
    st.fit_di_cur = st.di_cur;
    st.fit_returned = 0;
    st.fit_lean = 0;
  }
  if (st.fit_on && st.fit_n == 2 * st.fit_w) {
    i128 fit_num, fit_den;
    fit_sums(st.fit_t, st.fit_z, 2 * st.fit_w, &fit_num, &fit_den);
    int quotient = sat(floor_div(-2 * fit_num + 256 * fit_den, 512 * fit_den), TDET_QUOT_MAX);
    st.fit_on = 0;
    st.chk_pending = 1;
    st.chk_wait = TDET_CHK_DELAY;
    st.chk_di_cap = sat((i64)quotient - st.fit_i_base, TDET_ISUM_MAX);
    st.chk_di_fit = fit_di_fit();
    st.sec_hold_chk = 1;
  }

  if (second) {
    out->second = 1;
    out->di_second = sat((i64)st.i_load - st.i_base, TDET_ISUM_MAX);
  }

  /* The first valid sample fills the course history, and a false trip's pair
     takes the checked sample's code. */
  for (int i = TDET_COURSE - 1; i > 0; i--)
    st.course_hist[i] = st.course_fill ? in->code : st.course_hist[i - 1];
  st.course_hist[0] = in->code;
  st.course_fill = 0;
  if (false_trip) {
    st.course_hist[1] = in->code;
    st.course_hist[2] = in->code;
  }

  st.prev_valid = 1;
  st.prev_dev = dev;
  st.prev_ts = in->ts;
}

/* RESET VALUES */
#define FIELD(reg, fld) \
  {#reg "." #fld, (int)((AG_##reg##_RESET & AG_##reg##_##fld##_MASK) >> AG_##reg##_##fld##_SHIFT)}

static const struct {
  const char *name;
  int value;
} reset_fields[] = {
    FIELD(TDET_THRESH, HIGH),       FIELD(TDET_THRESH, LOW),         FIELD(TDET_SLOPE, MIN),
    FIELD(TDET_RELEASE, BAND),      FIELD(TDET_RELEASE, COUNT),      FIELD(TDET_RELEASE, WINDOW),
    FIELD(TDET_PLAUS, REL),         FIELD(TDET_PLAUS, ABS),          FIELD(TDET_SECOND, STEP),
    FIELD(TDET_SECOND, COUNT),      FIELD(TDET_FALSE, BAND),         FIELD(CBS_WINDOW, I_MAX),
    FIELD(CBS_WINDOW, I_MIN),
    {"SENSE_HAMPEL_V.TOL",
     (int)((AG_SENSE_HAMPEL_V_RESET & AG_SENSE_HAMPEL_TOL_MASK) >> AG_SENSE_HAMPEL_TOL_SHIFT)},
    FIELD(PROT_OC, LIMIT),
};

int model_tdet_di_fit(void) { return st.last_di_fit; }

int model_tdet_armed(void) { return st.armed; }

int model_tdet_reset(const char *field) {
  for (size_t i = 0; i < sizeof(reset_fields) / sizeof(reset_fields[0]); i++)
    if (strcmp(reset_fields[i].name, field) == 0) return reset_fields[i].value;
  return -1;
}

/* DPI */
#ifdef __cplusplus
extern "C" {
#endif

int tm_selftest(void);
int tm_reset(const char *field);
void tm_init(void);
void tm_config(int th_high, int th_low, int slope_min, int band, int count, int window,
               int plaus_rel, int plaus_abs, int second_step, int second_count);
void tm_fit_window(int window);
void tm_terms(long long inv_esr, long long c_gain, long long esr_gain, long long inv_tau);
void tm_plant(double c_uf, double esr_uohm);
void tm_beat(int run, int ok, int code, int ts, int vref, int isum, int isum_ok, int event_open,
             int i_work, int *dev, int *slope, int *win_ok, int *i_load, int *trip, int *dir_up,
             int *trip_ts, int *i_base, int *di_cur, int *chk, int *di_cap, int *plaus_fault,
             int *plaus_margin, int *second_held, int *second, int *di_second,
             double *slope_exact);
int tm_di_fit(void);
int tm_armed(void);
void tm_false_band(int band);
int tm_false_trip(void);
int tm_dev_base(void);

#ifdef __cplusplus
}
#endif

int tm_reset(const char *field) { return model_tdet_reset(field); }

void tm_init(void) { model_tdet_init(); }

void tm_config(int th_high, int th_low, int slope_min, int band, int count, int window,
               int plaus_rel, int plaus_abs, int second_step, int second_count) {
  model_tdet_cfg_t config = {th_high,   th_low,    slope_min,   band,         count,
                             window,    plaus_rel, plaus_abs,   second_step, second_count,
                             window};
  model_tdet_config(&config);
}

void tm_fit_window(int window) { model_tdet_fit_window(window); }

void tm_terms(long long inv_esr, long long c_gain, long long esr_gain, long long inv_tau) {
  model_tdet_terms_t plant = {inv_esr, c_gain, esr_gain, inv_tau};
  model_tdet_terms(&plant);
}

void tm_plant(double c_uf, double esr_uohm) {
  model_tdet_terms_t plant;
  model_tdet_plant_terms(c_uf, esr_uohm, &plant);
  model_tdet_terms(&plant);
}

void tm_beat(int run, int ok, int code, int ts, int vref, int isum, int isum_ok, int event_open,
             int i_work, int *dev, int *slope, int *win_ok, int *i_load, int *trip, int *dir_up,
             int *trip_ts, int *i_base, int *di_cur, int *chk, int *di_cap, int *plaus_fault,
             int *plaus_margin, int *second_held, int *second, int *di_second,
             double *slope_exact) {
  model_tdet_in_t in = {run, ok, code, ts, vref, isum, isum_ok, event_open, i_work};
  model_tdet_out_t out;
  model_tdet_beat(&in, &out);
  *dev = out.dev;
  *slope = out.slope;
  *win_ok = out.win_ok;
  *i_load = out.i_load;
  *trip = out.trip;
  *dir_up = out.dir_up;
  *trip_ts = out.trip_ts;
  *i_base = out.i_base;
  *di_cur = out.di_cur;
  *chk = out.chk;
  *di_cap = out.di_cap;
  *plaus_fault = out.plaus_fault;
  *plaus_margin = out.plaus_margin;
  *second_held = out.second_held;
  *second = out.second;
  *di_second = out.di_second;
  *slope_exact = out.slope_exact;
}

int tm_di_fit(void) { return model_tdet_di_fit(); }

int tm_armed(void) { return model_tdet_armed(); }

void tm_false_band(int band) { model_tdet_false_band(band); }

int tm_false_trip(void) { return st.last_false; }

int tm_dev_base(void) { return st.dev_base; }

/* SELF-TEST
   Closed-form cases: a ramp with a gap in the timestamps and across the wrap
   of the timestamp, and a load step on an ideal capacitor with ESR fed at a
   constant summed current. */
static int selftest_check(int ok, const char *what, double seen, double expected) {
  if (!ok) printf("Error: model closed-form case: %s %.3f, expected %.3f\n", what, seen, expected);
  return ok ? 0 : 1;
}

int tm_selftest(void) {
  model_tdet_cfg_t config = {48, 12, 256, 8, 16, 8, 48, 107, 320, 4, 8};
  model_tdet_in_t in = {1, 1, 0, 0, 2000, 0, 1, 0, 0};
  model_tdet_out_t out;
  model_tdet_terms_t plant;
  int failures = 0;

  /* a ramp of a quarter LSB a tick, one strobe missing inside the window */
  model_tdet_plant_terms(1000.0, 300.0, &plant);
  for (int start = 0; start < 2; start++) {
    model_tdet_init();
    model_tdet_config(&config);
    model_tdet_terms(&plant);
    for (int k = 0; k < 14; k++) {
      int t = k < 6 ? 8 * k : 8 * k + 8;
      in.ts = (t + (start ? 65536 - 40 : 0)) & TDET_TS_MASK;
      in.code = 1000 + t / 4;
      in.vref = in.code;
      model_tdet_beat(&in, &out);
    }
    failures += selftest_check(out.slope == 256, "ramp slope", out.slope, 256.0);
  }
  int ramp_slope = out.slope;

  /* 1000 LSB load step on 500 LSB of summed current, then again with the sum
     lost on the fit's first and third sample */
  double c = plant.c_gain / 256.0;
  double esr = plant.esr_gain / 1048576.0;
  int step_at = 40;
  const int lost_at[3] = {-1, step_at + 2, step_at + 4};
  const int chk_at[3] = {step_at + 20, step_at + 21, step_at + 21};
  int di_cur = 0, di_cap = 0;
  for (int pass = 0; pass < 3; pass++) {
    double v_c = 2000.0;
    int tripped = 0, chk = 0;
    model_tdet_init();
    model_tdet_config(&config);
    model_tdet_terms(&plant);
    for (int k = 0; k < 72; k++) {
      double load = k >= step_at ? 1500.0 : 500.0;
      if (k > step_at) v_c += (500.0 - 1500.0) * 8.0 / c;
      in.ts = 8 * k;
      in.isum = 500;
      in.isum_ok = k != lost_at[pass];
      in.code = (int)lround(v_c + esr * (500.0 - load));
      in.vref = 2000;
      model_tdet_beat(&in, &out);
      if (out.trip && !tripped) {
        tripped = 1;
        failures += selftest_check(k == step_at + 1 && out.dir_up && out.trip_ts == 8 * step_at,
                                   "trip sample", k, step_at + 1);
        if (pass == 0) di_cur = out.di_cur;
      }
      if (out.chk && !chk) {
        chk = 1;
        if (pass == 0) di_cap = out.di_cap;
        failures += selftest_check(k == chk_at[pass], "chk beat", k, chk_at[pass]);
        failures += selftest_check(!out.plaus_fault, "plausibility fault", 1.0, 0.0);
        failures += selftest_check(abs(out.di_cap - 1000) < 50, "di_cap", out.di_cap, 1000.0);
      }
    }
    failures += selftest_check(tripped, "trip", 0.0, 1.0);
    failures += selftest_check(chk, "chk", 0.0, 1.0);
  }
  failures += selftest_check(abs(di_cur - 1000) < 100, "di_cur", di_cur, 1000.0);
  printf("model closed-form cases: ramp slope %d, step di_cur %d, di_cap %d, %d wrong\n",
         ramp_slope, di_cur, di_cap, failures);
  return failures;
}
