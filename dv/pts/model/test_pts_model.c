/* ===========================================================================
 * test_pts_model.c : self-test of the PCS timestamp model
 * ===========================================================================
 */
#include <math.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kt_pts_model.h"

#define HDR_DATA     1
#define HDR_CTRL     2
#define MAX_FRAMES   20000
#define UI_EXACT     (2097152.0L / 825.0L)

__extension__ typedef unsigned __int128 u128;

static int passed;
static int failed;
static uint64_t rng_state;

/* ===========================================================================
 * Checks and random numbers
 * ===========================================================================
 */
static void check(int ok, const char *format, ...)
{
  va_list args;
  if (ok) {
    passed++;
    return;
  }
  failed++;
  fprintf(stderr, "FAIL: ");
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fprintf(stderr, "\n");
}

static uint64_t rnd64(void)
{
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static int rnd(int n)
{
  return (int)(rnd64() % (uint64_t)n);
}

static int rnd_range(int low, int high)
{
  return low + rnd(high - low + 1);
}

/* ===========================================================================
 * Tap records
 * ===========================================================================
 */
typedef struct {
  svBit valid;
  svBitVecVal header;
  unsigned long long payload;
  svBit mark;
  int slot;
  long long id;
} tap_t;

typedef struct {
  int lane;
  int short_frame;
} frame_t;

static frame_t frames[MAX_FRAMES];

static void next_tap(void *line, tap_t *tap)
{
  kpm_line_next(line, &tap->valid, &tap->header, &tap->payload, &tap->mark,
                &tap->slot, &tap->id);
}

static int start_type_of(int pick)
{
  static const int types[3] = {0x78, 0x33, 0x66};
  return types[pick];
}

/* A frame is short when its point block holds the terminate block */
static int queue_frame(void *line, frame_t *frame, int max_length)
{
  int type = start_type_of(rnd(3));
  int length = rnd(4) == 0 ? rnd_range(1, 12) : rnd_range(13, max_length);
  frame->lane = type == 0x78 ? 0 : 4;
  frame->short_frame = type == 0x78 ? length < 8 : length < 4;
  kpm_line_frame(line, length, type, rnd(4));
  return type;
}

/* ===========================================================================
 * Scrambler and descrambler
 * ===========================================================================
 */
static uint64_t descramble_from_zero(uint64_t line)
{
  uint64_t history = 0;
  uint64_t clear = 0;
  int i;
  for (i = 0; i < 64; i++) {
    uint64_t bit = (line >> i) & 1;
    clear |= (bit ^ ((history >> 38) & 1) ^ ((history >> 57) & 1)) << i;
    history = (history << 1) | bit;
  }
  return clear;
}

static void test_descrambler(void)
{
  static unsigned long long sent[4000];
  void *line = kpm_line_new(11);
  void *chan = kpm_chan_new(0);
  int mismatches = 0;
  int unchanged = 0;
  int after_restart = 0;
  int cycle;

  kpm_line_mode(line, 0, 1, 0);
  kpm_chan_config(chan, 0, 0, 1);
  for (cycle = 0; cycle < 4000; cycle++) {
    sent[cycle] = rnd64();
    kpm_line_block(line, rnd(2) ? HDR_DATA : HDR_CTRL, sent[cycle]);
  }

  for (cycle = 0; cycle < 4000; cycle++) {
    tap_t tap;
    int flags, slot, lane;
    svBit align = (svBit)(cycle != 2000);
    next_tap(line, &tap);
    kpm_chan_step(chan, tap.valid, &tap.header, tap.payload, tap.mark, align,
                  0, &flags, &slot, &lane);
    if (tap.payload == sent[cycle]) {
      unchanged++;
    }
    /* Slots 0 and 2001 are the first after a restart */
    if (cycle == 0 || cycle == 2001) {
      if (kpm_chan_last_clear(chan) != descramble_from_zero(tap.payload)) {
        mismatches++;
      }
      continue;
    }
    if (kpm_chan_last_clear(chan) != sent[cycle]) {
      mismatches++;
    }
    if (cycle == 2002 && kpm_chan_last_clear(chan) == sent[cycle]) {
      after_restart = 1;
    }
  }
  check(mismatches == 0, "descrambler: %d slots differ from the expected",
        mismatches);
  check(unchanged < 4, "scrambler: %d payloads left the line unchanged",
        unchanged);
  check(after_restart, "descrambler: not exact one slot after a restart");

  /* Bypass takes the payload as it is */
  {
    void *clear_line = kpm_line_new(12);
    void *clear_chan = kpm_chan_new(0);
    int bad = 0;
    kpm_line_mode(clear_line, 0, 0, 0);
    kpm_chan_config(clear_chan, 0, 1, 1);
    for (cycle = 0; cycle < 500; cycle++) {
      tap_t tap;
      int flags, slot, lane;
      unsigned long long payload = rnd64();
      kpm_line_block(clear_line, HDR_DATA, payload);
      next_tap(clear_line, &tap);
      kpm_chan_step(clear_chan, tap.valid, &tap.header, tap.payload, tap.mark,
                    1, 0, &flags, &slot, &lane);
      if (tap.payload != payload || kpm_chan_last_clear(clear_chan) != payload) {
        bad++;
      }
    }
    check(bad == 0, "bypass: %d slots changed", bad);
  }
}

/* ===========================================================================
 * Codeword framing and the delta cross-check
 * ===========================================================================
 */
static uint64_t read_bits(const unsigned char *bits, int position, int count)
{
  uint64_t value = 0;
  int i;
  for (i = 0; i < count; i++) {
    value |= (uint64_t)bits[position + i] << i;
  }
  return value;
}

/* Decode one codeword back to its blocks and compare with the tap */
static int check_codeword(const unsigned char *bits, const unsigned char *kinds,
                          const unsigned char *writes, const tap_t *tap)
{
  int errors = 0;
  int position;
  int group;

  for (position = 0; position < KPM_CODEWORD_BITS; position++) {
    int parity = position >= 5140;
    if (writes[position] != 1) {
      errors++;
    }
    if ((kinds[position] == KPM_BIT_PARITY) != parity) {
      errors++;
    }
  }

  for (group = 0; group < 20; group++) {
    const tap_t *blocks = tap + 4 * group;
    int base = 257 * group;
    int block;
    int first_control = -1;
    int mask_position;

    if (!blocks[0].valid) {
      for (block = 0; block < 4; block++) {
        errors += blocks[block].valid;
      }
      for (position = base; position < base + 257; position++) {
        errors += kinds[position] != KPM_BIT_MARKER;
      }
      continue;
    }

    if (bits[base] == 1) {
      for (block = 0; block < 4; block++) {
        errors += blocks[block].header != HDR_DATA;
        errors += read_bits(bits, base + 1 + 64 * block, 64) !=
                  blocks[block].payload;
      }
      continue;
    }

    mask_position = base + 1;
    position = base + 5;
    for (block = 0; block < 4; block++) {
      int data = bits[mask_position + block];
      errors += data != (blocks[block].header == HDR_DATA);
      if (!data && first_control < 0) {
        uint64_t nibble = read_bits(bits, position, 4);
        uint64_t rest = read_bits(bits, position + 4, 56);
        first_control = block;
        errors += nibble != (blocks[block].payload & 0xF);
        errors += rest != (blocks[block].payload >> 8);
        position += 60;
      } else {
        errors += read_bits(bits, position, 64) != blocks[block].payload;
        position += 64;
      }
    }
    errors += first_control < 0;
    errors += position != base + 257;
  }
  return errors;
}

static void test_line_fec(int marker_period, int scramble, int codewords)
{
  void *line = kpm_line_new(21 + marker_period);
  static unsigned char bits[KPM_CODEWORD_BITS];
  static unsigned char kinds[KPM_CODEWORD_BITS];
  static unsigned char writes[KPM_CODEWORD_BITS];
  static int cover[80][2][2];
  static tap_t codeword[80];
  int data_checked = 0;
  int data_wrong = 0;
  int control_wrong = 0;
  int early_known = 0;
  int codeword_errors = 0;
  int codewords_checked = 0;
  int markers_seen = 0;
  int cycle;
  int missing;
  int slot;
  int lane;

  memset(cover, 0, sizeof(cover));
  kpm_line_mode(line, 1, scramble, marker_period);

  for (cycle = 0; cycle < 80 * codewords; cycle++) {
    tap_t tap;
    int count;
    if (kpm_line_pending(line) < 40) {
      frame_t frame;
      if (rnd(8) == 0) {
        /* Raw control and invalid blocks */
        kpm_line_block(line, rnd(3) == 0 ? rnd(2) * 3 : HDR_CTRL,
                       (rnd64() & ~0xFFull) | 0x1E);
      } else {
        queue_frame(line, &frame, 120);
      }
    }
    next_tap(line, &tap);
    count = tap.slot;
    if (count < 0 || count > 79 || tap.mark != (count == 0)) {
      check(0, "fec line: slot %d mark %d at cycle %d", count, tap.mark, cycle);
      return;
    }
    codeword[count] = tap;
    if (!tap.valid) {
      markers_seen++;
    }

    /* Delta is unknown until the group is complete */
    if (tap.valid && count % 4 != 3 &&
        kpm_line_delta(line, tap.id, 0) != KPM_DELTA_UNKNOWN) {
      early_known++;
    }

    if (count % 4 == 3) {
      int base = count - 3;
      int first_control = -1;
      int block;
      for (block = 0; block < 4; block++) {
        if (codeword[base + block].valid &&
            codeword[base + block].header != HDR_DATA && first_control < 0) {
          first_control = block;
        }
      }
      for (block = 0; block < 4; block++) {
        const tap_t *b = &codeword[base + block];
        int x = first_control > block;
        if (!b->valid) {
          continue;
        }
        for (lane = 0; lane <= 4; lane += 4) {
          int formula = kpm_chan_delta(NULL, 1, base + block, lane, x);
          int placed = kpm_line_delta(line, b->id, lane);
          if (b->header == HDR_DATA) {
            data_checked++;
            cover[base + block][lane / 4][x]++;
            if (placed != formula) {
              data_wrong++;
              if (data_wrong < 5) {
                fprintf(stderr, "slot %d lane %d x %d: placed %d formula %d\n",
                        base + block, lane, x, placed, formula);
              }
            }
          } else {
            /* The first control block lost bits 7:4 of its type field */
            int expected = formula;
            if (block == first_control && lane == 0) {
              expected = formula + 4;
            }
            control_wrong += placed != expected;
          }
        }
      }
    }

    if (count == 79) {
      long long done = kpm_line_codeword(line, bits, kinds, writes);
      codeword_errors += check_codeword(bits, kinds, writes, codeword);
      codewords_checked++;
      if (done != codewords_checked) {
        check(0, "codeword count %lld, expected %d", done, codewords_checked);
      }
    }
  }

  check(data_checked > 0 && data_wrong == 0,
        "delta (period %d): %d of %d data lanes off the formula",
        marker_period, data_wrong, data_checked);
  check(control_wrong == 0,
        "delta (period %d): %d control block lanes misplaced", marker_period,
        control_wrong);
  check(early_known == 0, "delta known before the group was complete (%d)",
        early_known);
  check(codewords_checked == codewords && codeword_errors == 0,
        "codeword (period %d): %d errors in %d codewords", marker_period,
        codeword_errors, codewords_checked);
  if (marker_period > 0) {
    int expected = 4 * ((codewords + marker_period - 1) / marker_period);
    check(markers_seen == expected, "marker slots %d, expected %d",
          markers_seen, expected);
  }

  /* Every slot, both lanes, both x where block m has a later block */
  missing = 0;
  for (slot = 0; slot < 80; slot++) {
    for (lane = 0; lane < 2; lane++) {
      missing += cover[slot][lane][0] == 0;
      if (slot % 4 != 3) {
        missing += cover[slot][lane][1] == 0;
      } else {
        missing += cover[slot][lane][1] != 0;
      }
    }
  }
  check(missing == 0, "delta coverage: %d slot, lane and x cases missed",
        missing);
}

static void test_line_plain(void)
{
  void *line = kpm_line_new(31);
  int wrong = 0;
  int cycle;
  kpm_line_mode(line, 0, 1, 1024);
  for (cycle = 0; cycle < 2000; cycle++) {
    tap_t tap;
    frame_t frame;
    if (kpm_line_pending(line) < 20) {
      queue_frame(line, &frame, 100);
    }
    next_tap(line, &tap);
    wrong += !tap.valid || tap.mark || tap.slot != -1 || tap.id != cycle;
    wrong += kpm_line_delta(line, tap.id, 0) != kpm_chan_delta(NULL, 0, 0, 0, 0);
    wrong += kpm_line_delta(line, tap.id, 4) != kpm_chan_delta(NULL, 0, 0, 4, 0);
  }
  check(wrong == 0, "plain line: %d slots wrong", wrong);
  check(kpm_chan_delta(NULL, 0, 0, 4, 0) == 34 &&
        kpm_chan_delta(NULL, 1, 79, 0, 0) == -138 &&
        kpm_chan_delta(NULL, 1, 0, 4, 1) == 37,
        "delta formula ends");
}

/* A mode change waits for the codeword boundary */
static void test_line_mode_change(void)
{
  void *line = kpm_line_new(41);
  tap_t tap;
  int cycle;
  int wrong = 0;
  kpm_line_mode(line, 1, 1, 2);
  for (cycle = 0; cycle < 50; cycle++) {
    next_tap(line, &tap);
  }
  kpm_line_mode(line, 0, 1, 2);
  for (; cycle < 80; cycle++) {
    next_tap(line, &tap);
    wrong += tap.slot != cycle;
  }
  next_tap(line, &tap);
  wrong += tap.slot != -1;
  kpm_line_mode(line, 1, 1, 2);
  next_tap(line, &tap);
  wrong += tap.slot != 0 || !tap.mark || tap.valid;
  check(wrong == 0, "mode change: %d cycles wrong", wrong);
}

/* ===========================================================================
 * Transmit predictor on generated lines
 * ===========================================================================
 */
static void test_transmit(int fec, int scramble, int marker_period)
{
  void *line = kpm_line_new(51 + fec * 2 + scramble);
  void *chan = kpm_chan_new(0);
  int queued = 0;
  int points = 0;
  int wrong_lane = 0;
  int wrong_error = 0;
  int wrong_slot = 0;
  int wrong_unlocked = 0;
  int wrong_delta = 0;
  int deltas = 0;
  long long point_ids[MAX_FRAMES];
  int cycle;

  kpm_line_mode(line, fec, scramble, marker_period);
  kpm_chan_config(chan, fec, !scramble, 1);

  /* The first slot is descrambled against zeros, so it must not be a start */
  kpm_line_block(line, HDR_CTRL, 0x1E);

  for (cycle = 0; cycle < 60000; cycle++) {
    tap_t tap;
    int flags, slot, lane;
    if (cycle < 59000 && kpm_line_pending(line) < 30 && queued < MAX_FRAMES) {
      queue_frame(line, &frames[queued], 300);
      queued++;
    }
    next_tap(line, &tap);
    if (kpm_chan_step(chan, tap.valid, &tap.header, tap.payload, tap.mark, 1,
                      0, &flags, &slot, &lane)) {
      const frame_t *frame = &frames[points < queued ? points : 0];
      int expect_unlocked = fec && cycle < 80;
      wrong_lane += lane != frame->lane || !!(flags & KPM_FLAG_LANE4) != (lane == 4);
      wrong_error += !!(flags & KPM_FLAG_POINT_ERR) != frame->short_frame;
      wrong_slot += slot != tap.slot;
      wrong_unlocked += !!(flags & KPM_FLAG_UNLOCKED) != expect_unlocked;
      wrong_unlocked += (flags & KPM_FLAG_UNCONFIGURED) != 0;
      point_ids[points % MAX_FRAMES] = tap.id;
      points++;
    }
    {
      int delta, x;
      while (kpm_chan_pop_delta(chan, &delta, &x)) {
        const frame_t *frame = &frames[deltas];
        long long id = point_ids[deltas % MAX_FRAMES];
        int placed = kpm_line_delta(line, id, frame->lane);
        /* A short frame's point block is its terminate block, whose lane 0
         * the formula misses when it is the group's first control block */
        if (!frame->short_frame || frame->lane == 4 || !fec) {
          wrong_delta += placed != delta;
        }
        deltas++;
      }
    }
  }
  check(points == queued && points > 1000,
        "transmit fec %d scramble %d: %d points for %d frames", fec, scramble,
        points, queued);
  check(kpm_chan_counter(chan, 0) == points, "transmit: STARTS %lld for %d",
        kpm_chan_counter(chan, 0), points);
  check(wrong_lane == 0, "transmit: %d lanes wrong", wrong_lane);
  check(wrong_error == 0, "transmit: %d point errors wrong", wrong_error);
  check(wrong_slot == 0, "transmit: %d slots wrong", wrong_slot);
  check(wrong_unlocked == 0, "transmit: %d lock flags wrong", wrong_unlocked);
  check(deltas == points && wrong_delta == 0,
        "transmit: %d of %d predicted deltas differ from the line", wrong_delta,
        deltas);
}

/* ===========================================================================
 * Hand-made tap sequences
 * ===========================================================================
 */

/* Tokens: C idle, S start 0x78, s start 0x33, o start 0x66, D data, T
 * terminate 0x87, t terminate 0xFF, X control of a bad type, E header 00,
 * F header 11, - valid low. An upper-case A or lower-case a before a token
 * sets alignment high or low from then on. */
typedef struct {
  int points;
  int flags[16];
  int lanes[16];
} outcome_t;

static outcome_t run_sequence(void *chan, const char *sequence)
{
  outcome_t outcome;
  svBit align = 1;
  const char *p;
  memset(&outcome, 0, sizeof(outcome));
  for (p = sequence; *p; p++) {
    svBit valid = 1;
    svBitVecVal header = HDR_CTRL;
    unsigned long long payload = 0x1E;
    int flags, slot, lane;
    switch (*p) {
    case 'A': align = 1; continue;
    case 'a': align = 0; continue;
    case 'C': break;
    case 'S': payload = 0xD555555555555578ull; break;
    case 's': payload = 0x5555550000000033ull; break;
    case 'o': payload = 0x5555550000000066ull; break;
    case 'D': header = HDR_DATA; payload = 0x0706050403020100ull; break;
    case 'T': payload = 0x87; break;
    case 't': payload = 0x07060504030201FFull; break;
    case 'X': payload = 0x00; break;
    case 'E': header = 0; break;
    case 'F': header = 3; break;
    case '-': valid = 0; payload = 0; break;
    default: continue;
    }
    if (kpm_chan_step(chan, valid, &header, payload, 0, align, 0, &flags,
                      &slot, &lane)) {
      if (outcome.points < 16) {
        outcome.flags[outcome.points] = flags;
        outcome.lanes[outcome.points] = lane;
      }
      outcome.points++;
    }
  }
  return outcome;
}

static void expect_sequence(int receive, const char *sequence, int points,
                            const int *flags)
{
  void *chan = kpm_chan_new(receive);
  outcome_t outcome;
  int i;
  kpm_chan_config(chan, 0, 1, 1);
  outcome = run_sequence(chan, sequence);
  check(outcome.points == points, "%s \"%s\": %d points, expected %d",
        receive ? "receive" : "transmit", sequence, outcome.points, points);
  for (i = 0; flags && i < points && i < 16 && i < outcome.points; i++) {
    check(outcome.flags[i] == flags[i], "%s \"%s\": point %d flags 0x%x, "
          "expected 0x%x", receive ? "receive" : "transmit", sequence, i,
          outcome.flags[i], flags[i]);
  }
}

static void test_sequences(void)
{
  static const int one_error[] = {KPM_FLAG_POINT_ERR};
  static const int clean[] = {0, 0, 0};
  static const int lane4[] = {0, KPM_FLAG_LANE4};
  static const int unlocked[] = {KPM_FLAG_UNLOCKED};
  static const int transmit_run[] = {KPM_FLAG_POINT_ERR,
                                     KPM_FLAG_LANE4 | KPM_FLAG_POINT_ERR, 0};

  /* Back-to-back starts: only the first is passed */
  expect_sequence(1, "CCSSDDTCC", 1, one_error);
  expect_sequence(1, "CCSsDDTCSDTC", 2, NULL);
  /* T followed by D leads to RX_E, D then RX_D, and the start is lost */
  expect_sequence(1, "CSDTDDSDTCSDDTC", 2, clean);
  expect_sequence(1, "CSDTDCSDTCSDTC", 2, clean);
  /* T followed by a start passes it, also across a valid-low cycle */
  expect_sequence(1, "CSDDTSDDTC", 2, clean);
  expect_sequence(1, "CSDT--SDTC", 2, clean);
  expect_sequence(1, "CSDtoDDTC", 2, lane4);
  /* T followed by T leads to RX_E, and that T followed by a start to RX_T */
  expect_sequence(1, "CSDTTSDTC", 2, NULL);
  expect_sequence(1, "CSDTTDSDTC", 1, NULL);
  /* T followed by an error block leads to RX_E */
  expect_sequence(1, "CSDTESDTC", 1, NULL);
  expect_sequence(1, "CSDTXSDTC", 1, NULL);
  /* From RX_INIT a data block or an error block leads to RX_E */
  expect_sequence(1, "DSDTCSDTC", 1, NULL);
  expect_sequence(1, "ECSDTC", 1, NULL);
  expect_sequence(1, "FSDTCCSDT", 1, NULL);
  /* No start while alignment is low, RX_INIT after it */
  expect_sequence(1, "CCaSDDTCASDDTC", 1, clean);
  expect_sequence(1, "CSDDaDATSDTC", 1, NULL);
  /* A passed start is stamped when alignment falls before its point */
  expect_sequence(1, "CSaDDTC", 1, unlocked);
  /* Transmit stamps every start, whatever alignment is */
  expect_sequence(0, "CSsSDDT", 3, transmit_run);
  expect_sequence(0, "CaSADDTC", 1, unlocked);
  expect_sequence(0, "DTSDTXSDT", 2, clean);

  /* Unconfigured, and lanes of the point */
  {
    void *chan = kpm_chan_new(0);
    outcome_t outcome;
    kpm_chan_config(chan, 0, 1, 0);
    outcome = run_sequence(chan, "CoDC");
    check(outcome.points == 1 &&
          outcome.flags[0] == (KPM_FLAG_LANE4 | KPM_FLAG_UNCONFIGURED) &&
          outcome.lanes[0] == 4, "unconfigured: flags 0x%x lane %d",
          outcome.flags[0], outcome.lanes[0]);
  }

  /* A start as the first slot after a restart is flagged with the
   * descrambler on. The taps are scrambled from a zero history, so the
   * descrambler is exact from its first slot. */
  {
    static const char clear_blocks[] = "SDDTCCsDDTCC";
    int receive;
    for (receive = 0; receive < 2; receive++) {
      void *chan = kpm_chan_new(receive);
      uint64_t history = 0;
      int seen[2] = {-1, -1};
      int points = 0;
      const char *p;
      kpm_chan_config(chan, 0, 0, 1);
      for (p = clear_blocks; *p; p++) {
        svBitVecVal header = *p == 'D' ? HDR_DATA : HDR_CTRL;
        uint64_t clear = *p == 'S'   ? 0xD555555555555578ull
                         : *p == 's' ? 0x5555550000000033ull
                         : *p == 'T' ? 0x87ull
                         : *p == 'C' ? 0x1Eull
                                     : rnd64();
        uint64_t line = 0;
        int flags, slot, lane;
        int i;
        for (i = 0; i < 64; i++) {
          uint64_t bit = ((clear >> i) ^ (history >> 38) ^ (history >> 57)) & 1;
          history = (history << 1) | bit;
          line |= bit << i;
        }
        if (kpm_chan_step(chan, 1, &header, line, 0, 1, 0, &flags, &slot,
                          &lane)) {
          if (points < 2) {
            seen[points] = flags;
          }
          points++;
        }
      }
      check(points == 2 && seen[0] == KPM_FLAG_UNLOCKED &&
            seen[1] == KPM_FLAG_LANE4,
            "restart (%s): %d points, flags 0x%x then 0x%x",
            receive ? "receive" : "transmit", points, seen[0], seen[1]);
    }
  }
}

/* ===========================================================================
 * Group of a point block after a stray mark
 * ===========================================================================
 */
/* The tracker locks on the marks of cycles 0, 80 and 160. The start block is
 * at slot 43 and its point block at slot 44, block 0 of group 11. A stray
 * mark follows the point block inside its group, and a control block may
 * follow at or after it. The group stays the four cycles from the point
 * block, so x is 1 whenever that control block falls inside them. */
static void test_group_after_mark(void)
{
  const int point = 204;
  int mark_after;
  int control_after;

  for (mark_after = 1; mark_after <= 3; mark_after++) {
    for (control_after = 1; control_after <= 4; control_after++) {
      void *chan = kpm_chan_new(0);
      int settled = 0;
      int x = -1;
      int delta = 0;
      int cycle;

      kpm_chan_config(chan, 1, 1, 1);
      for (cycle = 0; cycle < point + 8; cycle++) {
        svBitVecVal header = HDR_CTRL;
        unsigned long long payload = 0x1E;
        svBit mark = (cycle % 80 == 0 && cycle < point) || cycle == point + mark_after;
        int flags, slot, lane;
        int popped_delta, popped_x;

        if (cycle == point - 1) {
          payload = 0xD555555555555578ull;
        } else if (cycle >= point && cycle != point + control_after) {
          header = HDR_DATA;
          payload = rnd64();
        }
        kpm_chan_step(chan, 1, &header, payload, mark, 1, 0, &flags, &slot,
                      &lane);
        while (kpm_chan_pop_delta(chan, &popped_delta, &popped_x)) {
          settled++;
          x = popped_x;
          delta = popped_delta;
        }
      }
      check(settled == 1 && x == (control_after <= 3) &&
            delta == kpm_chan_delta(NULL, 1, 44, 0, control_after <= 3),
            "mark %d and control block %d cycles after the point block: "
            "%d points, x %d, delta %d", mark_after, control_after, settled, x,
            delta);
    }
  }
}

/* ===========================================================================
 * Slot tracker
 * ===========================================================================
 */
static void test_tracker(void)
{
  void *chan = kpm_chan_new(0);
  int cycle;
  int wrong = 0;
  int flags, slot, lane;
  svBitVecVal header = HDR_CTRL;

  kpm_chan_config(chan, 1, 1, 1);
  for (cycle = 0; cycle < 700; cycle++) {
    svBit mark = (svBit)(cycle == 0 || cycle == 80 || cycle == 160 ||
                         cycle == 200 || cycle == 240 || cycle == 320 ||
                         cycle == 480 || cycle == 600 || cycle == 680);
    svBit align = (svBit)(cycle != 590);
    header = (cycle == 10 || cycle == 590) ? 0 : (cycle == 11 ? 3 : HDR_CTRL);
    kpm_chan_step(chan, 1, &header, 0x1E, mark, align, 0, &flags, &slot,
                  &lane);
    {
      int tracker = kpm_chan_tracker(chan);
      int locked = tracker & 1;
      int count = (tracker >> 8) & 0x7F;
      int expect_locked = (cycle >= 80 && cycle < 200) ||
                          (cycle >= 320 && cycle < 400) ||
                          (cycle >= 480 && cycle < 560) || cycle >= 680;
      wrong += locked != expect_locked;
      if (cycle >= 200 && cycle < 240) {
        wrong += count != cycle - 200;
      }
    }
  }
  check(wrong == 0, "tracker: %d cycles with the wrong lock or count", wrong);
  check(kpm_chan_counter(chan, 3) == 2, "tracker: MISPLACED %lld, expected 2",
        kpm_chan_counter(chan, 3));
  check(kpm_chan_counter(chan, 4) == 2, "tracker: MISSING %lld, expected 2",
        kpm_chan_counter(chan, 4));
  check(kpm_chan_counter(chan, 5) == 2, "tracker: BAD_HEADER %lld, expected 2",
        kpm_chan_counter(chan, 5));

  /* A change of FEC clears lock */
  kpm_chan_config(chan, 0, 1, 1);
  kpm_chan_config(chan, 1, 1, 1);
  check((kpm_chan_tracker(chan) & 3) == 0, "tracker: lock kept over FEC change");
  kpm_chan_clear_counters(chan);
  check(kpm_chan_counter(chan, 3) == 0, "tracker: counters not cleared");
}

/* ===========================================================================
 * Stamp arithmetic
 * ===========================================================================
 */
static void test_arithmetic(void)
{
  static const struct {
    int count;
    long long term;
  } terms[] = {
    {1, 2542}, {-1, -2542}, {2, 5084}, {-2, -5084}, {100, 254200},
    {164, 416888}, {-265, -673631}, {0, 0}
  };
  double worst = 0.0;
  int hidden = 0;
  int wrong = 0;
  int count;
  int i;

  for (i = 0; i < (int)(sizeof(terms) / sizeof(terms[0])); i++) {
    unsigned long long stamp = kpm_spec_stamp(0, 1000000, 0, terms[i].count);
    check(stamp == (unsigned long long)(1000000 + terms[i].term),
          "U(%d): %lld, expected %lld", terms[i].count,
          (long long)stamp - 1000000, terms[i].term);
  }
  check(kpm_spec_stamp(1, 5, 10, 0) == (unsigned long long)-5ll,
        "receive delay and wrap");
  check(kpm_spec_stamp(0, 0xFFFFFFFFFFFFFFFFull, 2, 0) == 1, "stamp wrap");

  for (count = -265; count <= 164; count++) {
    unsigned long long stamp = kpm_spec_stamp(0, 0, 0, count);
    double error = kpm_formula_error(0, stamp, 0, 0, count);
    double shifted_up = kpm_formula_error(0, stamp + 1, 0, 0, count);
    double shifted_down = kpm_formula_error(0, stamp - 1, 0, 0, count);
    if (fabs(error) > worst) {
      worst = fabs(error);
    }
    wrong += fabs(shifted_up - error - 1.0) > 1e-9;
    hidden += fabs(shifted_up) <= 0.51 || fabs(shifted_down) <= 0.51;
  }
  check(worst <= 0.51, "formula error %.6f LSB over every count", worst);
  check(wrong == 0, "formula error not linear in the stamp (%d)", wrong);
  printf("model: worst arithmetic error %.6f LSB, %d counts where a 1-LSB "
         "fault stays within 0.51\n", worst, hidden);

  wrong = 0;
  for (i = 0; i < 1000000; i++) {
    int receive = rnd(2);
    unsigned long long time_value = rnd64();
    int delay = (int)(uint32_t)rnd64();
    int c = rnd_range(-265, 164);
    unsigned long long stamp = kpm_spec_stamp(receive, time_value, delay, c);
    double error = kpm_formula_error(receive, stamp, time_value, delay, c);
    long double reference = (long double)(long long)(stamp - time_value) -
                            (receive ? -(long double)delay : (long double)delay) -
                            c * UI_EXACT;
    wrong += fabs(error) > 0.51;
    wrong += fabsl(reference - error) > 1e-6L;
  }
  check(wrong == 0, "random stamps: %d outside 0.51 LSB or off the reference",
        wrong);
}

static void test_line_error(void)
{
  static const double ppm_values[] = {0.0, 100.0, -100.0, 37.5};
  int wrong = 0;
  int caught = 0;
  int trials = 0;
  int i;
  int k;

  for (k = 0; k < 4; k++) {
    double ppm = ppm_values[k];
    for (i = 0; i < 200000; i++) {
      int receive = ppm != 0.0 ? 1 : rnd(2);
      long long period = receive ? 2560000 + llround(2.56 * ppm) : 2560000;
      long long cycle_fs = (long long)rnd(1 << 30) * period + rnd(1000);
      unsigned long long time_value =
          (unsigned long long)(((u128)cycle_fs *
                                65536) / 1000000);
      int phase = rnd(128);
      int delta = rnd_range(-138, 37);
      int delay = rnd_range(-20000000, 20000000);
      int count = receive ? delta - phase : phase + delta;
      unsigned long long stamp = kpm_spec_stamp(receive, time_value, delay, count);
      double error = kpm_line_error(receive, stamp, cycle_fs, delay, phase,
                                    delta, ppm);
      double budget = kpm_line_budget(receive, count, delay, ppm);
      long double scale = receive ? 1.0L + (long double)ppm * 1e-6L : 1.0L;
      long double truth = (long double)cycle_fs * 65536.0L / 1e6L +
                          (receive ? (-(long double)delay + count * UI_EXACT) * scale
                                   : (long double)delay + count * UI_EXACT);
      long double reference = (long double)stamp - truth;
      wrong += fabs(error) > budget;
      wrong += fabsl(reference - error) > 1e-3L;
      if (ppm == 0.0) {
        wrong += error > 0.51 || error < -1.51;
        trials++;
        caught += fabs(kpm_line_error(receive, stamp + 4, cycle_fs, delay,
                                      phase, delta, ppm)) > budget &&
                  fabs(kpm_line_error(receive, stamp - 4, cycle_fs, delay,
                                      phase, delta, ppm)) > budget;
      }
    }
  }
  check(wrong == 0, "line error: %d stamps outside the budget or the "
        "reference", wrong);
  check(caught == trials, "line error: a 4-LSB fault passed %d of %d times",
        trials - caught, trials);
  check(fabs(kpm_line_budget(1, -203, 0, 100.0) - (1.51 + 203 * 2542.0024e-4)) <
        1e-9, "budget at 100 ppm");
}

/* ===========================================================================
 * Main
 * ===========================================================================
 */
int main(int argc, char **argv)
{
  uint64_t seed = argc > 1 ? strtoull(argv[1], NULL, 0) : 1;
  rng_state = seed;
  printf("model: seed %llu\n", (unsigned long long)seed);

  test_descrambler();
  test_line_plain();
  test_line_mode_change();
  test_line_fec(3, 1, 600);
  test_line_fec(0, 0, 300);
  test_transmit(1, 1, 5);
  test_transmit(1, 0, 0);
  test_transmit(0, 1, 0);
  test_sequences();
  test_group_after_mark();
  test_tracker();
  test_arithmetic();
  test_line_error();

  printf("model: %d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
