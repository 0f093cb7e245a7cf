#include <stdint.h>
#include <stdlib.h>
#include <string.h>

/* Reference model of the event log and the capture buffer, written from the
   Event log and Capture sections of the interface specification. Times are
   absolute clock numbers, so the 16-bit timestamp wrap plays no part. */

#ifdef __cplusplus
extern "C" {
#endif

int elog_reset(void);
int elog_clock(long long cycle, int beat, int ok, int dev, long long strobe, int trip,
               int event_open, int band);
int elog_record(long long cycle, int dir, int fallback, int di, int t_on, int t_off, int t_hold,
                int takeover, long long trip_strobe);
int elog_finish(void);
int elog_field(long long latch_cycle, int age, int field);
int elog_status(long long cycle, int field);

int ecap_arm(long long cycle, int pre, int post);
int ecap_clock(long long cycle, int beat, long long entry, int trigger);
int ecap_result(int field);
long long ecap_entry(int index);

#ifdef __cplusplus
}
#endif

/* EVENT LOG */
enum {
  F_VALID,
  F_SEQ,
  F_DIR,
  F_FALLBACK,
  F_PEAK,
  F_DI,
  F_T_ON,
  F_T_OFF,
  F_T_HOLD,
  F_SETTLE,
  F_TAKEOVER,
  F_TRIP_TS
};

enum { S_TOTAL, S_LOST, S_HELD };

#define LOG_DEPTH 16
#define MAX_EVENTS 4096
#define SETTLE_TOP 0xFFFFFFll

typedef struct {
  long long written; /* clock whose closing edge writes the entry */
  int field[F_TRIP_TS + 1];
} entry_t;

static entry_t events[MAX_EVENTS];
static int num_events;

static struct {
  int active;
  int peak;
  int peak_mag;
  int out_seen;
  long long out_strobe;
} meas;

int elog_reset(void) {
  num_events = 0;
  memset(&meas, 0, sizeof(meas));
  return 0;
}

/* One clock: the aligned sample of the clock (if any) and the trip. A record
   in the same clock is given by elog_record after this call. */
static int pending_beat;
static int pending_ok;
static int pending_dev;
static long long pending_strobe;
static int pending_band;
static int pending_trip;
static int pending_open;

static void fold(void) {
  if (!meas.active || !pending_beat || !pending_ok) return;
  if (abs(pending_dev) > meas.peak_mag) {
    meas.peak = pending_dev;
    meas.peak_mag = abs(pending_dev);
  }
  if (abs(pending_dev) > pending_band) {
    meas.out_seen = 1;
    meas.out_strobe = pending_strobe;
  }
}

static void start(void) {
  memset(&meas, 0, sizeof(meas));
  meas.active = 1;
  if (pending_beat && pending_ok) {
    meas.peak = pending_dev;
    meas.peak_mag = abs(pending_dev);
    if (abs(pending_dev) > pending_band) {
      meas.out_seen = 1;
      meas.out_strobe = pending_strobe;
    }
  }
}

static int recorded_this_clock;

int elog_clock(long long cycle, int beat, int ok, int dev, long long strobe, int trip,
               int event_open, int band) {
  (void)cycle;
  pending_beat = beat;
  pending_ok = ok;
  pending_dev = dev;
  pending_strobe = strobe;
  pending_band = band;
  pending_trip = trip;
  pending_open = event_open;
  recorded_this_clock = 0;
  return 0;
}

/* Closes the clock after elog_clock and an optional elog_record. A record
   takes the clock's sample as its last one, and a trip that meets no open
   event then starts the next measurement with the same sample. */
int elog_finish(void) {
  if (!recorded_this_clock) fold();
  if (pending_trip && !pending_open) start();
  return 0;
}

int elog_record(long long cycle, int dir, int fallback, int di, int t_on, int t_off, int t_hold,
                int takeover, long long trip_strobe) {
  entry_t *entry;
  long long settle = 0;
  if (num_events >= MAX_EVENTS) return -1;
  fold();
  recorded_this_clock = 1;
  entry = &events[num_events];
  entry->written = cycle + 1;
  entry->field[F_VALID] = 1;
  entry->field[F_SEQ] = (num_events + 1) & 0xFFFF;
  entry->field[F_DIR] = dir;
  entry->field[F_FALLBACK] = fallback;
  entry->field[F_PEAK] = meas.active ? meas.peak : 0;
  entry->field[F_DI] = di;
  entry->field[F_T_ON] = t_on;
  entry->field[F_T_OFF] = t_off;
  entry->field[F_T_HOLD] = t_hold;
  if (meas.active && meas.out_seen) {
    settle = meas.out_strobe - trip_strobe;
    if (settle > SETTLE_TOP) settle = SETTLE_TOP;
  }
  entry->field[F_SETTLE] = (int)settle;
  entry->field[F_TAKEOVER] = takeover;
  entry->field[F_TRIP_TS] = (int)(trip_strobe & 0xFFFF);
  num_events++;
  meas.active = 0;
  return 0;
}

/* Entries whose write edge lies before the given clock */
static int visible(long long cycle) {
  int n = 0;
  while (n < num_events && events[n].written < cycle) n++;
  return n;
}

int elog_field(long long latch_cycle, int age, int field) {
  int n = visible(latch_cycle);
  int held = n < LOG_DEPTH ? n : LOG_DEPTH;
  if (age >= held) return 0;
  return events[n - 1 - age].field[field];
}

int elog_status(long long cycle, int field) {
  int n = visible(cycle);
  switch (field) {
    case S_TOTAL: return n & 0xFFFF;
    case S_LOST: return n > LOG_DEPTH ? (n - LOG_DEPTH > 0xFFFF ? 0xFFFF : n - LOG_DEPTH) : 0;
    default: return n < LOG_DEPTH ? n : LOG_DEPTH;
  }
}

/* CAPTURE */
enum { C_DONE_CYCLE, C_COUNT, C_START, C_TRIGGERED, C_ARMED };

#define CAP_DEPTH 1024
#define MAX_BEATS 65536

static long long cap_beats[MAX_BEATS];
static int cap_recorded;
static long long cap_arm_cycle;
static int cap_armed;
static int cap_triggered;
static int cap_pre;
static int cap_post;
static int cap_kept;
static int cap_post_written;
static int cap_first;
static long long cap_done_cycle = -1;

int ecap_arm(long long cycle, int pre, int post) {
  cap_arm_cycle = cycle;
  cap_armed = 1;
  cap_triggered = 0;
  cap_pre = pre > CAP_DEPTH ? CAP_DEPTH : pre;
  cap_post = post > CAP_DEPTH - cap_pre ? CAP_DEPTH - cap_pre : post;
  cap_recorded = 0;
  cap_kept = 0;
  cap_post_written = 0;
  cap_first = 0;
  cap_done_cycle = -1;
  return 0;
}

int ecap_clock(long long cycle, int beat, long long entry, int trigger) {
  int done_now = cap_triggered && cap_post_written == cap_post;
  if (!cap_armed || cycle <= cap_arm_cycle || done_now) return 0;
  if (beat) {
    if (cap_recorded >= MAX_BEATS) return -1;
    cap_beats[cap_recorded++] = entry;
    if (cap_triggered) {
      cap_post_written++;
      if (cap_post_written == cap_post) cap_done_cycle = cycle + 1;
    }
  }
  if (trigger && !cap_triggered) {
    cap_triggered = 1;
    cap_kept = cap_recorded < cap_pre ? cap_recorded : cap_pre;
    cap_first = cap_recorded - cap_kept;
    if (cap_post == 0) cap_done_cycle = cycle + 1;
  }
  return 0;
}

int ecap_result(int field) {
  switch (field) {
    case C_DONE_CYCLE: return (int)cap_done_cycle;
    case C_COUNT:
      if (cap_triggered) return cap_kept + cap_post_written;
      return cap_recorded < CAP_DEPTH ? cap_recorded : CAP_DEPTH;
    case C_START: {
      int count = ecap_result(C_COUNT);
      return (cap_recorded - count) & (CAP_DEPTH - 1);
    }
    case C_TRIGGERED: return cap_triggered;
    default: return cap_armed;
  }
}

long long ecap_entry(int index) {
  int position = cap_first + index;
  if (!cap_triggered || position >= cap_recorded) return -1;
  return cap_beats[position];
}
