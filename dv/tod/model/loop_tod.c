/* ===========================================================================
 * loop_tod.c : servo loop and holdover figures on the time-of-day model
 * ===========================================================================
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kt_tod_model.h"

__extension__ typedef unsigned __int128 u128;
__extension__ typedef __int128 i128;

#define SEC16           ((int64_t)1000000000 << 16)
#define SEC48           ((u128)1000000000 << 48)
#define PPT             1000000000000LL   /* offsets in parts per 10^12 */
#define PULSE_CYCLES    16

#define FREQ_WINDOW     16

static int passed;
static int failed;
static uint64_t rng_state;

/* ===========================================================================
 * Random numbers and checks
 * ===========================================================================
 */
static uint64_t rnd64(void)
{
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static int64_t rnd_range(int64_t low, int64_t high)
{
  return low + (int64_t)(rnd64() % (uint64_t)(high - low + 1));
}

static void check(int ok)
{
  if (ok) {
    passed++;
  } else {
    failed++;
  }
}

/* ===========================================================================
 * Loop setup
 * ===========================================================================
 */
typedef struct {
  const char *name;
  uint64_t period_ns;       /* clock period as programmed */
  uint64_t period_frac;
  uint64_t clock_num;       /* true clock period in ns, as a fraction */
  uint64_t clock_den;
  int kp_mantissa;
  int kp_shift;
  int ki_mantissa;
  int ki_shift;
  uint64_t step_threshold;  /* 2^-16 ns */
  uint64_t lock_threshold;
  uint64_t unlock_threshold;
  int lock_count;
  uint64_t freq_limit;      /* 2^-48 ns per cycle */
  int step_mode;
  int pps_filter;
  int64_t pps_comp;
  uint32_t pps_window;
  uint32_t pps_holdoff;
  uint32_t pps_timeout;
  int exact_comp;           /* PPS_COMP is (F + 2) periods */
  int target_lock;          /* samples */
  double target_phase;      /* ns */
  double target_freq;       /* ppb over 16 samples, 0 for none */
} setup_t;

typedef struct {
  int lock_sample;          /* first sample after which the state is locked */
  double max_phase;         /* ns, true phase error after lock */
  double max_freq;          /* ppb, 16-sample average after lock */
  int unlocks;
  int rejected;
  double hold_drift;        /* ns, largest drift in holdover */
  double hold_bound;        /* ns, bound at that sample */
  double hold_worst_ratio;  /* largest drift over its bound */
  double hold_freq;         /* ppb, frequency error of the held adjustment */
  int hold_entered;
  int capture_wrong;        /* e minus the true phase outside [0, P] */
  double capture_low;       /* ns, least and largest e minus true phase */
  double capture_high;
} result_t;

static u128 period_of(const setup_t *s)
{
  return (u128)s->period_ns << 48 | s->period_frac;
}

static void configure(void *h, const setup_t *s)
{
  ktm_config(h, s->period_ns, s->period_frac, KTM_MODE_PPS, s->step_mode, 0, 0,
             s->freq_limit, s->kp_mantissa, s->kp_shift, s->ki_mantissa,
             s->ki_shift, s->step_threshold, s->lock_threshold,
             s->unlock_threshold, s->lock_count, s->pps_filter, s->pps_comp,
             (int)s->pps_window, (int)s->pps_holdoff, (int)s->pps_timeout, 0,
             100000000);
}

/* ===========================================================================
 * True time
 * ===========================================================================
 */
/* True times are counted in units of 1/(clock_den x 2^16) ns, so a clock
 * period is clock_num x 2^16 units, and cycle n begins at clock_phase plus n
 * periods. Reference edge j comes at (j s + phase) / (1 + y), with y =
 * offset / 10^12. */
typedef struct {
  const setup_t *setup;
  int64_t offset;           /* ppt */
  int64_t phase;            /* 2^-16 ns */
  uint64_t clock_phase;     /* units, below one period */
} truth_t;

/* Cycle k of the first clock edge after edge j, and the edge's place in the
 * cycle before, as a fraction */
static uint64_t edge_cycle(const truth_t *t, int64_t j, long double *fraction)
{
  i128 den = (i128)PPT + t->offset;
  i128 period = (i128)t->setup->clock_num << 16;
  i128 when = ((i128)j * SEC16 + t->phase) * (i128)t->setup->clock_den * PPT;
  i128 since = when - (i128)t->clock_phase * den;
  i128 cycles = since / (period * den);
  i128 rest = since - cycles * period * den;
  *fraction = (long double)rest / (long double)(period * den);
  return (uint64_t)cycles + 1;
}

static i128 tod_total(void *h)
{
  unsigned long long sec;
  unsigned long long frac;
  int ns;
  ktm_tod(h, &sec, &ns, &frac);
  return (i128)sec * (i128)SEC48 + ((i128)(unsigned)ns << 48) + (i128)frac;
}

/* Time of day at a reference edge, less its whole second, in ns within half
 * a second. The edge falls in cycle k - 1 at the given fraction of it, where
 * tod_o moves from T(k - 5) to T(k - 4); the model is run up to cycle k - 4. */
static long double true_phase(void *h, uint64_t k, long double fraction)
{
  i128 second = (i128)SEC48;
  i128 before;
  i128 step;
  long double value;
  ktm_run(h, k - 5 - ktm_cycles(h));
  before = tod_total(h);
  ktm_run(h, 1);
  step = tod_total(h) - before;
  if (step < 0) {
    step += second << 48;
  }
  value = (long double)(before % second) + fraction * (long double)step;
  value /= (long double)((u128)1 << 48);
  while (value >= 5e8L) {
    value -= 1e9L;
  }
  while (value < -5e8L) {
    value += 1e9L;
  }
  return value;
}

/* ===========================================================================
 * One run
 * ===========================================================================
 */
static void drive_edge(void *h, uint64_t k)
{
  int i;
  ktm_run(h, k - ktm_cycles(h));
  for (i = 0; i < PULSE_CYCLES; i++) {
    ktm_cycle(h, KTM_CMD_NONE, 0, 0, 0, 0, 1);
  }
  ktm_cycle(h, KTM_CMD_NONE, 0, 0, 0, 0, 0);
  ktm_run(h, 40);
}

static long double held_frequency(void *h, const setup_t *s, const truth_t *t)
{
  int state;
  int lock;
  long long integ;
  long long adj;
  long long sample;
  svBit busy;
  long double rate;
  ktm_servo(h, &state, &lock, &integ, &adj, &sample, &busy);
  rate = ((long double)(i128)period_of(s) + (long double)adj) /
         ((long double)((u128)1 << 48) * (long double)s->clock_num / (long double)s->clock_den);
  return (rate / (1.0L + (long double)t->offset / (long double)PPT) - 1.0L) * 1e9L;
}

static result_t run(const setup_t *s, int64_t offset, int64_t phase,
                    uint64_t clock_phase, int samples, int hold_seconds,
                    int verbose)
{
  void *h = ktm_new();
  truth_t t;
  result_t r;
  long double *pe = (long double *)calloc((size_t)samples + 1, sizeof(long double));
  int *locked = (int *)calloc((size_t)samples + 1, sizeof(int));
  int64_t j;

  memset(&r, 0, sizeof(r));
  r.lock_sample = -1;
  t.setup = s;
  t.offset = offset;
  t.phase = phase;
  t.clock_phase = clock_phase;
  configure(h, s);
  ktm_cycle(h, KTM_CMD_NONE, 0, 0, 0, 0, 0);

  for (j = 1; j <= samples; j++) {
    long double fraction;
    uint64_t k = edge_cycle(&t, j, &fraction);
    int state;
    int lock;
    long long integ;
    long long adj;
    long long sample;
    svBit busy;
    pe[j] = true_phase(h, k, fraction);
    drive_edge(h, k);
    if (s->exact_comp) {
      unsigned long long raw_sec;
      unsigned long long comp_sec;
      int raw_ns;
      int raw_frac;
      int comp_ns;
      int comp_frac;
      long long e;
      svBit accepted;
      long double gap;
      long double period = (long double)(i128)period_of(s) / (long double)((u128)1 << 48);
      long double slack = (s->pps_filter + 2) * (long double)s->freq_limit /
                          (long double)((u128)1 << 48) + 1e-3L;
      ktm_last_edge(h, &raw_sec, &raw_ns, &raw_frac, &comp_sec, &comp_ns, &comp_frac, &e,
                    &accepted);
      gap = (long double)e / 65536.0L - pe[j];
      gap -= 1e9L * (long double)(long long)((gap + (gap < 0 ? -5e8L : 5e8L)) / 1e9L);
      if (j == 1 || gap < r.capture_low) {
        r.capture_low = (double)gap;
      }
      if (j == 1 || gap > r.capture_high) {
        r.capture_high = (double)gap;
      }
      r.capture_wrong += gap < -slack || gap > period + slack;
    }
    ktm_servo(h, &state, &lock, &integ, &adj, &sample, &busy);
    locked[j] = state == KTM_STATE_LOCKED;
    if (verbose) {
      printf("  sample %3lld: true %14.3Lf ns, e %16.3f ns, state %d, adj %lld\n",
             (long long)j, pe[j], (double)sample / 65536.0, state, adj);
    }
    if (locked[j] && r.lock_sample < 0) {
      r.lock_sample = (int)j;
    }
    if (r.lock_sample > 0 && !locked[j]) {
      r.unlocks++;
    }
  }
  r.rejected = ktm_counter(h, KTM_CNT_PPS_REJECTED);

  /* phase after lock: the samples that follow the locking one */
  if (r.lock_sample > 0) {
    for (j = r.lock_sample + 1; j <= samples; j++) {
      long double a = pe[j] < 0 ? -pe[j] : pe[j];
      if (a > r.max_phase) {
        r.max_phase = (double)a;
      }
      if (j + FREQ_WINDOW <= samples) {
        long double f = (pe[j + FREQ_WINDOW] - pe[j]) / FREQ_WINDOW;
        if (f < 0) {
          f = -f;
        }
        if (f > r.max_freq) {
          r.max_freq = (double)f;
        }
      }
    }
  }

  /* holdover: no pulses after the last sample */
  if (hold_seconds > 0) {
    long double last = pe[samples];
    long double held = 0;
    int have_held = 0;
    for (j = samples + 1; j <= samples + hold_seconds; j++) {
      long double fraction;
      uint64_t k = edge_cycle(&t, j, &fraction);
      long double now = true_phase(h, k, fraction);
      long double drift = now - last;
      long double bound;
      int state = 0;
      int lock;
      long long integ;
      long long adj;
      long long sample;
      svBit busy;
      ktm_servo(h, &state, &lock, &integ, &adj, &sample, &busy);
      if (state == KTM_STATE_HOLDOVER && !have_held) {
        held = held_frequency(h, s, &t);
        have_held = 1;
        r.hold_entered = 1;
      }
      if (!have_held) {
        continue;
      }
      if (drift < 0) {
        drift = -drift;
      }
      bound = (held < 0 ? -held : held) * (long double)(j - samples) +
              (long double)(i128)period_of(s) / (long double)((u128)1 << 48);
      if (drift / bound > r.hold_worst_ratio) {
        r.hold_worst_ratio = (double)(drift / bound);
        r.hold_drift = (double)drift;
        r.hold_bound = (double)bound;
      }
    }
    r.hold_freq = (double)held;
  }
  free(pe);
  free(locked);
  ktm_free(h);
  return r;
}

/* ===========================================================================
 * Campaign
 * ===========================================================================
 */
typedef struct {
  int runs;
  int worst_lock;
  int never_locked;
  double worst_phase;
  double worst_freq;
  int unlocks;
  int rejected;
  double worst_hold_ratio;
  double worst_hold_drift;
  double worst_hold_bound;
  double worst_hold_freq;
  int hold_missing;
  int phase_miss;
  int freq_miss;
  int lock_miss;
  int hold_miss;
  double capture_low;
  double capture_high;
} summary_t;

static void add(summary_t *sum, const setup_t *s, const result_t *r, int holdover)
{
  sum->runs++;
  if (r->lock_sample < 0) {
    sum->never_locked++;
    sum->lock_miss++;
  } else {
    if (r->lock_sample > sum->worst_lock) {
      sum->worst_lock = r->lock_sample;
    }
    sum->lock_miss += r->lock_sample > s->target_lock;
  }
  if (r->max_phase > sum->worst_phase) {
    sum->worst_phase = r->max_phase;
  }
  if (r->max_freq > sum->worst_freq) {
    sum->worst_freq = r->max_freq;
  }
  sum->phase_miss += r->max_phase > s->target_phase;
  sum->freq_miss += s->target_freq > 0 && r->max_freq > s->target_freq;
  sum->unlocks += r->unlocks;
  sum->rejected += r->rejected;
  if (holdover) {
    if (!r->hold_entered) {
      sum->hold_missing++;
    }
    if (r->hold_worst_ratio > sum->worst_hold_ratio) {
      sum->worst_hold_ratio = r->hold_worst_ratio;
      sum->worst_hold_drift = r->hold_drift;
      sum->worst_hold_bound = r->hold_bound;
    }
    if ((r->hold_freq < 0 ? -r->hold_freq : r->hold_freq) > sum->worst_hold_freq) {
      sum->worst_hold_freq = r->hold_freq < 0 ? -r->hold_freq : r->hold_freq;
    }
    sum->hold_miss += !r->hold_entered || r->hold_worst_ratio > 1.0;
  }
}

static void print_setup(const setup_t *s)
{
  printf("%s: registers\n", s->name);
  printf("  PERIOD           %llu ns + %llu / 2^48\n",
         (unsigned long long)s->period_ns, (unsigned long long)s->period_frac);
  printf("  KP               mantissa %d, shift %d\n", s->kp_mantissa, s->kp_shift);
  printf("  KI               mantissa %d, shift %d\n", s->ki_mantissa, s->ki_shift);
  printf("  STEP_THRESHOLD   %llu (%.0f ns)\n", (unsigned long long)s->step_threshold,
         (double)s->step_threshold / 65536.0);
  printf("  LOCK_THRESHOLD   %llu (%.1f ns)\n", (unsigned long long)s->lock_threshold,
         (double)s->lock_threshold / 65536.0);
  printf("  UNLOCK_THRESHOLD %llu (%.1f ns)\n", (unsigned long long)s->unlock_threshold,
         (double)s->unlock_threshold / 65536.0);
  printf("  LOCK_COUNT       %d\n", s->lock_count);
  printf("  FREQ_LIMIT       %llu (%.1f ppm of the period)\n",
         (unsigned long long)s->freq_limit,
         (double)s->freq_limit / (double)(i128)period_of(s) * 1e6);
  printf("  STEP_MODE        %d\n", s->step_mode);
  printf("  PPS_FILTER       %d\n", s->pps_filter);
  printf("  PPS_COMP         %lld (%.3f ns)\n", (long long)s->pps_comp,
         (double)s->pps_comp / 65536.0);
  printf("  PPS_WINDOW       %u ns\n", s->pps_window);
  printf("  PPS_HOLDOFF      %u ns\n", s->pps_holdoff);
  printf("  PPS_TIMEOUT      %u ns\n", s->pps_timeout);
}

static void campaign(const setup_t *s, int random_runs, int samples, int hold_seconds,
                     uint64_t seed)
{
  summary_t sum;
  int i;
  int corner;
  static const int64_t corner_offsets[] = {-100000000, 100000000, -100000000, 100000000, 0};
  static const int64_t corner_phases[] = {-SEC16 / 2, -SEC16 / 2, SEC16 / 2 - 1,
                                          SEC16 / 2 - 1, 0};
  memset(&sum, 0, sizeof(sum));
  sum.capture_low = 1e30;
  sum.capture_high = -1e30;
  rng_state = seed;
  print_setup(s);
  printf("%s: %d random runs and 5 corners of %d samples, holdover %d s\n", s->name,
         random_runs, samples, hold_seconds);
  for (i = 0; i < random_runs + 5; i++) {
    int64_t offset;
    int64_t phase;
    uint64_t clock_phase = rnd64() % (s->clock_num << 16);
    result_t r;
    if (i < random_runs) {
      offset = rnd_range(-100000000, 100000000);
      phase = rnd_range(-SEC16 / 2, SEC16 / 2 - 1);
    } else {
      corner = i - random_runs;
      offset = corner_offsets[corner];
      phase = corner_phases[corner];
    }
    r = run(s, offset, phase, clock_phase, samples, hold_seconds, 0);
    add(&sum, s, &r, hold_seconds > 0);
    check(r.lock_sample > 0 && r.lock_sample <= s->target_lock);
    check(r.max_phase <= s->target_phase);
    if (s->target_freq > 0) {
      check(r.max_freq <= s->target_freq);
    }
    if (s->exact_comp) {
      check(r.capture_wrong == 0);
      if (r.capture_low < sum.capture_low) {
        sum.capture_low = r.capture_low;
      }
      if (r.capture_high > sum.capture_high) {
        sum.capture_high = r.capture_high;
      }
    }
    if (hold_seconds > 0) {
      check(r.hold_entered);
      check(r.hold_entered && r.hold_worst_ratio <= 1.0);
    }
    if (r.lock_sample < 0 || r.lock_sample > s->target_lock || r.max_phase > s->target_phase ||
        (s->target_freq > 0 && r.max_freq > s->target_freq) ||
        (hold_seconds > 0 && r.hold_worst_ratio > 1.0)) {
      printf("  run %d (offset %+.6f ppm, phase %+.9f s): lock %d, phase %.3f ns, "
             "freq %.4f ppb, holdover %.3f of its bound\n", i,
             (double)offset / 1e6, (double)phase / 65536e9, r.lock_sample, r.max_phase,
             r.max_freq, r.hold_worst_ratio);
    }
  }
  printf("%s: worst lock sample            %d (target %d)\n", s->name, sum.worst_lock,
         s->target_lock);
  printf("%s: runs never locked            %d\n", s->name, sum.never_locked);
  printf("%s: worst true phase after lock  %.3f ns (target %.1f ns)\n", s->name,
         sum.worst_phase, s->target_phase);
  if (s->target_freq > 0) {
    printf("%s: worst 16-sample freq error   %.4f ppb (target %.1f ppb)\n", s->name,
           sum.worst_freq, s->target_freq);
  } else {
    printf("%s: worst 16-sample freq error   %.4f ppb (no target)\n", s->name,
           sum.worst_freq);
  }
  printf("%s: samples unlocked after lock  %d, edges rejected %d\n", s->name, sum.unlocks,
         sum.rejected);
  if (s->exact_comp) {
    printf("%s: measured minus true phase    %.4f to %.4f ns (within one period)\n",
           s->name, sum.capture_low, sum.capture_high);
  }
  if (hold_seconds > 0) {
    printf("%s: holdover worst drift         %.3f ns against a bound of %.3f ns "
           "(%.3f of it)\n", s->name, sum.worst_hold_drift, sum.worst_hold_bound,
           sum.worst_hold_ratio);
    printf("%s: holdover worst held freq     %.4f ppb\n", s->name, sum.worst_hold_freq);
    printf("%s: runs not in holdover         %d\n", s->name, sum.hold_missing);
  }
  printf("%s: runs missing a target: lock %d, phase %d, frequency %d, holdover %d\n",
         s->name, sum.lock_miss, sum.phase_miss, sum.freq_miss, sum.hold_miss);
}

/* ===========================================================================
 * Main
 * ===========================================================================
 */
/* Gain M x 2^s nearest to value, with the widest mantissa */
static void gain(double value, int *mantissa, int *shift)
{
  double scaled = value;
  int s = 0;
  while (scaled * 2.0 < 65535.5 && s > -32) {
    scaled *= 2.0;
    s--;
  }
  while (scaled > 65535.5 && s < 31) {
    scaled /= 2.0;
    s++;
  }
  *shift = s;
  *mantissa = (int)(scaled + 0.5);
}

/* Servo settings for a clock period in ns (whole ns), with the
 * proportional and integral factors per sample at 1 s samples */
static void derive(setup_t *s, const char *name, uint64_t period_ns, uint64_t period_frac,
                   uint64_t clock_num, uint64_t clock_den, double proportional,
                   double integral)
{
  double cycles = 1e9 * (double)clock_den / (double)clock_num;
  u128 period = (u128)period_ns << 48 | period_frac;
  memset(s, 0, sizeof(*s));
  s->name = name;
  s->period_ns = period_ns;
  s->period_frac = period_frac;
  s->clock_num = clock_num;
  s->clock_den = clock_den;
  gain(proportional * 4294967296.0 / cycles, &s->kp_mantissa, &s->kp_shift);
  gain(integral * 4294967296.0 / cycles, &s->ki_mantissa, &s->ki_shift);
  s->freq_limit = (uint64_t)(period / 2000);   /* 500 ppm */
  s->step_mode = 1;
  s->pps_holdoff = 500000000u;
  s->pps_timeout = 1100000000u;
}

int main(int argc, char **argv)
{
  uint64_t seed = argc > 1 ? strtoull(argv[1], NULL, 0) : 1;
  int runs = argc > 2 ? atoi(argv[2]) : 200;
  setup_t chip;
  setup_t rtl;

  /* 390.625 MHz, 1 s samples, the block's targets */
  derive(&chip, "loop_390MHz", 2, 157625986957967ull, 64, 25, 0.7, 0.2);
  chip.step_threshold = 1000000ull << 16;
  chip.lock_threshold = 4u << 16;
  chip.unlock_threshold = 16u << 16;
  chip.lock_count = 8;
  chip.pps_filter = 4;
  chip.pps_comp = 1006633;      /* (F + 2) periods */
  chip.exact_comp = 1;
  chip.pps_window = 1000;
  chip.target_lock = 64;
  chip.target_phase = 4.0;
  chip.target_freq = 1.0;

  /* RTL loop test: 1 ms period, a second is 1,000 cycles, its targets */
  derive(&rtl, "loop_1ms", 1000000, 0, 1000000, 1, 0.7, 0.2);
  rtl.step_threshold = 10000000ull << 16;
  rtl.lock_threshold = 2000000ull << 16;
  rtl.unlock_threshold = 4000000ull << 16;
  rtl.lock_count = 8;
  rtl.pps_filter = 1;
  rtl.pps_comp = (int64_t)3000000 << 16;   /* (F + 2) periods */
  rtl.exact_comp = 1;
  rtl.pps_window = 20000000;
  rtl.target_lock = 64;
  rtl.target_phase = 2.0 * 1000000;

  printf("tod_loop: seed %llu\n", (unsigned long long)seed);
  /* one traced run at 390.625 MHz, LOOP_TRACE giving the offset in ppt */
  if (getenv("LOOP_TRACE")) {
    run(&chip, atoll(getenv("LOOP_TRACE")), -SEC16 / 2, 12345, 60, 0, 1);
    return 0;
  }
  campaign(&chip, runs, 300, 100, seed);
  campaign(&rtl, runs, 200, 100, seed + 1);
  printf("tod_loop: %d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
