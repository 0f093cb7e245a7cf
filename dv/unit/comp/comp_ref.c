#include <stdint.h>
#include <string.h>

/* The C++ build of the other simulator needs C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

#define RATE_MAX 4
#define COEF_FRAC 20
#define DUTY_TO_HIST 6
#define NUM_COEF 7
#define QUEUE_SIZE 64
#define HIST_MAX 0x7FFFFF

/* coefficient order in a bank: b0 b1 b2 b3 a1 a2 a3 */
enum { B0 = 0, A1 = 4 };

typedef struct {
  int duty;
  int sat;
  int bank;
} comp_result_t;

static struct {
  int64_t coef[2][NUM_COEF];
  int64_t err[4];  /* e[n] .. e[n-3] */
  int64_t out[3];  /* u[n-1] .. u[n-3] */
  int count;
  int sum;
  int rate;
  int held;        /* limited code of the last valid beat */
  int held_valid;  /* a valid beat has been seen since reset */
  int step_prev;   /* COMP_STEP.STEP of the clock before */
  int limited;     /* beats whose code the limit moved */
  int held_steps;  /* updates that kept the integrator step out of the history */
  comp_result_t queue[QUEUE_SIZE];
  int head;
  int tail;
} ref;

static int64_t floor_shift(int64_t value, int shift)
{
  int64_t scale = (int64_t)1 << shift;
  if (value >= 0) {
    return value / scale;
  }
  return -((-value + scale - 1) / scale);
}

void comp_ref_reset(void)
{
  memset(&ref, 0, sizeof(ref));
}

void comp_ref_set_coef(int bank, int index, int value)
{
  /* registers hold 24-bit two's complement */
  int64_t v = value & 0xFFFFFF;
  if (v & 0x800000) {
    v -= 0x1000000;
  }
  ref.coef[bank & 1][index] = v;
}

static void push(int duty, int sat, int bank)
{
  ref.queue[ref.tail % QUEUE_SIZE].duty = duty;
  ref.queue[ref.tail % QUEUE_SIZE].sat = sat;
  ref.queue[ref.tail % QUEUE_SIZE].bank = bank;
  ref.tail++;
}

static void update(int err_now, int bank, int duty_min, int duty_max)
{
  int64_t acc = 0;
  int64_t lo = (int64_t)duty_min << DUTY_TO_HIST;
  int64_t hi = (int64_t)duty_max << DUTY_TO_HIST;
  int64_t x;
  int64_t u;
  int64_t g = 0;
  int64_t entry;
  int sat;

  ref.err[3] = ref.err[2];
  ref.err[2] = ref.err[1];
  ref.err[1] = ref.err[0];
  ref.err[0] = err_now;

  for (int i = 0; i < 4; i++) {
    acc += ref.coef[bank][B0 + i] * ref.err[i] * ((int64_t)1 << COEF_FRAC);
    g += ref.coef[bank][B0 + i];
  }
  for (int i = 0; i < 3; i++) {
    acc -= ref.coef[bank][A1 + i] * ref.out[i];
  }
  g *= err_now;

  x = floor_shift(acc, COEF_FRAC);
  u = x;
  if (u < lo) {
    u = lo;
  }
  if (u > hi) {
    u = hi;
  }
  sat = (x < lo) || (x > hi);

  /* the integrator step stays out of the history past a limit */
  if (x > hi && g >= 0) {
    entry = (x - g > hi) ? x - g : hi;
    ref.held_steps++;
  } else if (x < lo && g < 0) {
    entry = (x - g < lo) ? x - g : lo;
    ref.held_steps++;
  } else {
    entry = x;
  }
  if (entry > HIST_MAX) {
    entry = HIST_MAX;
  }
  if (entry < -HIST_MAX - 1) {
    entry = -HIST_MAX - 1;
  }

  ref.out[2] = ref.out[1];
  ref.out[1] = ref.out[0];
  ref.out[0] = entry;

  push((int)(u >> DUTY_TO_HIST), sat, bank);
}

/*
 * One clock of inputs. Returns 1 when the clock completes an average and so
 * schedules an update.
 */
int comp_ref_clock(int beat, int ok, int code, int vref, int run, int freeze, int preset,
                   int preset_duty, int rate, int bank, int duty_min, int duty_max, int step)
{
  int first;
  int target;
  int step_now;

  if (rate > RATE_MAX) {
    rate = RATE_MAX;
  }

  /* error step limit on every valid beat, with the STEP of the clock before */
  step_now = ref.step_prev;
  ref.step_prev = step;
  if (beat && ok) {
    if (!ref.held_valid || !run || step_now == 0) {
      ref.held = code;
    } else if (code > ref.held + step_now) {
      ref.held += step_now;
      ref.limited++;
    } else if (code < ref.held - step_now) {
      ref.held -= step_now;
      ref.limited++;
    } else {
      ref.held = code;
    }
    ref.held_valid = 1;
    code = ref.held;
  }

  if (preset) {
    for (int i = 0; i < 4; i++) {
      ref.err[i] = 0;
    }
    for (int i = 0; i < 3; i++) {
      ref.out[i] = (int64_t)preset_duty << DUTY_TO_HIST;
    }
    ref.count = 0;
    return 0;
  }
  if (!run) {
    ref.count = 0;
    return 0;
  }
  if (freeze || !beat || !ok) {
    return 0;
  }

  first = (ref.count == 0) || (rate != ref.rate);
  ref.rate = rate;
  if (first) {
    ref.sum = code;
    ref.count = 1;
  } else {
    ref.sum += code;
    ref.count++;
  }

  target = 1 << rate;
  if (ref.count < target) {
    return 0;
  }
  ref.count = 0;
  update(vref - (ref.sum >> rate), bank, duty_min, duty_max);
  return 1;
}

/* Oldest expected update. Returns 0 when none is due. */
int comp_ref_pop(int *duty, int *sat, int *bank)
{
  if (ref.head == ref.tail) {
    return 0;
  }
  *duty = ref.queue[ref.head % QUEUE_SIZE].duty;
  *sat = ref.queue[ref.head % QUEUE_SIZE].sat;
  *bank = ref.queue[ref.head % QUEUE_SIZE].bank;
  ref.head++;
  return 1;
}

/* A preset cancels every update not yet signalled. */
void comp_ref_cancel(void)
{
  ref.head = ref.tail;
}

int comp_ref_limited(void)
{
  return ref.limited;
}

int comp_ref_held(void)
{
  return ref.held_steps;
}

int comp_ref_pending(void)
{
  return ref.tail - ref.head;
}

#ifdef __cplusplus
}
#endif
