/* ===========================================================================
 * test_model.c : self-test of the reference model
 * ===========================================================================
 */
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kt_model.h"

#define MAX_FRAME 2048
#define CORR_MAX  INT64_MAX
#define NS(x)     ((uint64_t)(x) << 16)

static int passed;
static int failed;
static int last_corr_offset;
static int last_csum_offset;
static uint64_t rng_state;

/* ===========================================================================
 * Open arrays without a simulator
 * ===========================================================================
 */
typedef struct {
  uint8_t *data;
  int size;
} fake_array_t;

int svLow(const svOpenArrayHandle h, int d)
{
  (void)h;
  (void)d;
  return 0;
}

int svSize(const svOpenArrayHandle h, int d)
{
  (void)d;
  return ((const fake_array_t *)h)->size;
}

void *svGetArrElemPtr1(const svOpenArrayHandle h, int index)
{
  return ((fake_array_t *)h)->data + index;
}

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

static uint32_t rnd(uint32_t n)
{
  return (uint32_t)(rnd64() % n);
}

/* ===========================================================================
 * Model calls on plain buffers
 * ===========================================================================
 */
static int egress(const uint8_t *frame, int len, uint64_t departure,
                  uint64_t ts, uint64_t link_delay, int32_t asym, int mode,
                  uint32_t latency, int32_t rate_ratio, uint8_t *out)
{
  fake_array_t in_array;
  fake_array_t out_array;
  int flags = -1;
  in_array.data = (uint8_t *)frame;
  in_array.size = MAX_FRAME;
  out_array.data = out;
  out_array.size = MAX_FRAME;
  kt_model_egress(&in_array, len, departure, ts, link_delay, asym, mode,
                  latency, rate_ratio, &out_array, &flags);
  last_corr_offset = (flags & KT_FLAG_CORR_MASK) >> KT_FLAG_CORR_SHIFT;
  last_csum_offset = (int)(((unsigned)flags & KT_FLAG_CSUM_MASK) >>
                           KT_FLAG_CSUM_SHIFT);
  return flags & ~(KT_FLAG_CORR_MASK | KT_FLAG_CSUM_MASK);
}

static int ingress_class(const uint8_t *frame, int len, int mode)
{
  fake_array_t array;
  array.data = (uint8_t *)frame;
  array.size = MAX_FRAME;
  return kt_model_ingress_class(&array, len, mode);
}

static int csum_status(const uint8_t *frame, int len)
{
  fake_array_t array;
  array.data = (uint8_t *)frame;
  array.size = MAX_FRAME;
  return kt_model_udp_csum_status(&array, len);
}

static int csum_error(const uint8_t *frame, int len)
{
  fake_array_t array;
  array.data = (uint8_t *)frame;
  array.size = MAX_FRAME;
  return kt_model_udp_csum_error(&array, len);
}

/* ===========================================================================
 * Frame builder with its own checksum code
 * ===========================================================================
 */
enum { L2 = 0, IPV4 = 1, IPV6 = 2 };
enum { CSUM_GOOD = 0, CSUM_BAD = 1, CSUM_ZERO = 2 };

typedef struct {
  int encap;
  int vlans;
  int msg;
  int port;
  int version;
  int64_t corr;
  int ptp_len;      /* PTP message bytes */
  int pad;          /* bytes after the datagram */
  int udp_len_adj;  /* added to the true UDP length */
  int csum;
  int cut;          /* frame length, 0 for whole */
} frame_spec_t;

typedef struct {
  int len;
  int h;
  int u;
  int p;
} frame_shape_t;

static void put16(uint8_t *b, int value)
{
  b[0] = (uint8_t)(value >> 8);
  b[1] = (uint8_t)value;
}

static int get16(const uint8_t *b)
{
  return (b[0] << 8) | b[1];
}

static uint64_t get64(const uint8_t *b)
{
  uint64_t value = 0;
  int i;
  for (i = 0; i < 8; i++) {
    value = (value << 8) | b[i];
  }
  return value;
}

static void put64(uint8_t *b, uint64_t value)
{
  int i;
  for (i = 7; i >= 0; i--) {
    b[i] = (uint8_t)value;
    value >>= 8;
  }
}

/* RFC 768 checksum before the zero-to-0xFFFF rule: the pseudo-header is laid
 * out as bytes and summed together with the datagram. */
static int checksum_raw(const uint8_t *f, int len, const frame_shape_t *s,
                        int encap)
{
  uint8_t buffer[4096];
  int udp_len = get16(f + s->u + 4);
  int end = s->u + udp_len;
  int n = 0;
  int i;
  uint32_t sum = 0;

  if (end > len) {
    end = len;
  }
  if (encap == IPV4) {
    memcpy(buffer, f + s->h + 12, 8);
    buffer[8] = 0;
    buffer[9] = 17;
    put16(buffer + 10, udp_len);
    n = 12;
  } else {
    memcpy(buffer, f + s->h + 8, 32);
    put16(buffer + 32, 0);
    put16(buffer + 34, udp_len);
    buffer[36] = buffer[37] = buffer[38] = 0;
    buffer[39] = 17;
    n = 40;
  }
  memcpy(buffer + n, f + s->u, (size_t)(end - s->u));
  buffer[n + 6] = buffer[n + 7] = 0;
  n += end - s->u;
  if (n & 1) {
    buffer[n++] = 0;
  }
  for (i = 0; i < n; i += 2) {
    sum += (uint32_t)get16(buffer + i);
    sum = (sum & 0xFFFF) + (sum >> 16);
  }
  return (int)(~sum & 0xFFFF);
}

static int checksum_good(const uint8_t *f, int len, const frame_shape_t *s,
                         int encap)
{
  int raw = checksum_raw(f, len, s, encap);
  return raw == 0 ? 0xFFFF : raw;
}

static frame_shape_t build_frame(uint8_t *f, const frame_spec_t *spec)
{
  frame_shape_t s;
  int offset = 12;
  int i;
  int datagram;

  memset(&s, 0, sizeof(s));
  for (i = 0; i < MAX_FRAME; i++) {
    f[i] = (uint8_t)rnd(256);
  }
  f[0] = 0x01;
  f[1] = 0x1B;
  f[6] &= 0xFE;

  /* Tags */
  for (i = 0; i < spec->vlans; i++) {
    put16(f + offset, rnd(2) ? 0x8100 : 0x88A8);
    put16(f + offset + 2, (int)rnd(4096));
    offset += 4;
  }
  put16(f + offset, spec->encap == L2 ? 0x88F7
                    : spec->encap == IPV4 ? 0x0800 : 0x86DD);
  s.h = offset + 2;

  /* IP and UDP */
  datagram = 8 + spec->ptp_len;
  if (spec->encap == L2) {
    s.u = -1;
    s.p = s.h;
  } else {
    if (spec->encap == IPV4) {
      f[s.h] = 0x45;
      put16(f + s.h + 2, 20 + datagram);
      put16(f + s.h + 6, rnd(2) ? 0x4000 : 0x0000);
      f[s.h + 9] = 17;
      s.u = s.h + 20;
    } else {
      f[s.h] = (uint8_t)(0x60 | (f[s.h] & 0x0F));
      put16(f + s.h + 4, datagram);
      f[s.h + 6] = 17;
      s.u = s.h + 40;
    }
    put16(f + s.u + 2, spec->port);
    put16(f + s.u + 4, datagram + spec->udp_len_adj);
    s.p = s.u + 8;
  }

  /* PTP header */
  f[s.p] = (uint8_t)((f[s.p] & 0xF0) | spec->msg);
  f[s.p + 1] = (uint8_t)((f[s.p + 1] & 0xF0) | spec->version);
  put16(f + s.p + 2, spec->ptp_len);
  put64(f + s.p + 8, (uint64_t)spec->corr);

  s.len = s.p + spec->ptp_len + spec->pad;

  /* Checksum over the whole frame, then the cut */
  if (spec->encap != L2) {
    int good = checksum_good(f, s.len, &s, spec->encap);
    int stored = good;
    if (spec->csum == CSUM_ZERO) {
      stored = 0;
    } else if (spec->csum == CSUM_BAD) {
      do {
        stored = (int)rnd(0x10000);
      } while ((stored % 0xFFFF) == (good % 0xFFFF) ||
               (spec->encap == IPV4 && stored == 0));
    }
    put16(f + s.u + 6, stored);
  }
  if (spec->cut > 0 && spec->cut < s.len) {
    s.len = spec->cut;
  }
  return s;
}

static frame_spec_t default_spec(int encap, int vlans, int msg)
{
  frame_spec_t spec;
  memset(&spec, 0, sizeof(spec));
  spec.encap = encap;
  spec.vlans = vlans;
  spec.msg = msg;
  spec.port = msg >= 8 ? 320 : 319;
  spec.version = 2;
  spec.ptp_len = 44;
  return spec;
}

/* ===========================================================================
 * Incremental rule of section 6.5, written out for comparison
 * ===========================================================================
 */
static uint32_t ones_add(uint32_t a, uint32_t b)
{
  uint32_t sum = a + b;
  return (sum & 0xFFFF) + (sum >> 16);
}

static int incremental_raw(int hc, uint64_t old_corr, uint64_t new_corr)
{
  uint32_t sum = (uint32_t)(~hc & 0xFFFF);
  int k;
  for (k = 0; k < 4; k++) {
    int shift = 48 - 16 * k;
    sum = ones_add(sum, (uint32_t)(~(old_corr >> shift) & 0xFFFF));
    sum = ones_add(sum, (uint32_t)((new_corr >> shift) & 0xFFFF));
  }
  return (int)(~sum & 0xFFFF);
}

static int incremental(int hc, uint64_t old_corr, uint64_t new_corr, int encap)
{
  int raw;
  if (encap == IPV4 && hc == 0) {
    return 0;
  }
  raw = incremental_raw(hc, old_corr, new_corr);
  return raw == 0 ? 0xFFFF : raw;
}

/* ===========================================================================
 * Hand-worked cases
 * ===========================================================================
 */
static void test_wrap(void)
{
  uint8_t f[MAX_FRAME];
  uint8_t out[MAX_FRAME];
  frame_spec_t spec = default_spec(L2, 0, 0);
  frame_shape_t s;
  int flags;

  spec.corr = 0;
  s = build_frame(f, &spec);
  flags = egress(f, s.len, 999 * NS(1), 0 - NS(1), 0, 0, 1, 0, 0, out);
  check(flags == (KT_FLAG_PTP | KT_FLAG_CORRECTED | KT_FLAG_EDITED),
        "wrap: flags 0x%x", flags);
  check(get64(out + s.p + 8) == NS(1000), "wrap: correction 0x%llx",
        (unsigned long long)get64(out + s.p + 8));
  check(s.len == 58, "untagged L2 Sync is 58 bytes, got %d", s.len);
}

static void test_rounding(void)
{
  uint64_t r = 1024;
  const int32_t half = 1 << 30;   /* res * rr = 2^40, half an LSB */

  check(kt_model_scaled(r, half) == 1025, "tie up: %lld",
        kt_model_scaled(r, half));
  check(kt_model_scaled(r, half - 1) == 1024, "below tie: %lld",
        kt_model_scaled(r, half - 1));
  check(kt_model_scaled(r, -half) == 1024, "negative tie: %lld",
        kt_model_scaled(r, -half));
  check(kt_model_scaled(r, -half - 1) == 1023, "below negative tie: %lld",
        kt_model_scaled(r, -half - 1));
  check(kt_model_scaled(3 * r, -half) == 3071, "tie -1.5: %lld",
        kt_model_scaled(3 * r, -half));
  check(kt_model_scaled(0, INT32_MIN) == 0, "zero residence");
  check(kt_model_scaled((1ull << 36) - 1, INT32_MAX) ==
            (long long)((1ull << 36) - 1 + (1ull << 26)),
        "largest in-range residence at +2^-10: %lld",
        kt_model_scaled((1ull << 36) - 1, INT32_MAX));
  check(kt_model_scaled((1ull << 36) - 1, INT32_MIN) ==
            (long long)((1ull << 36) - 1 - (1ull << 26)),
        "largest in-range residence at -2^-10: %lld",
        kt_model_scaled((1ull << 36) - 1, INT32_MIN));

  /* Exact comparison */
  check(kt_model_scaled_within(r, half, 1025, 0) == 0, "tie is 1/2 off");
  check(kt_model_scaled_within(r, half, 1025, 1) == 1, "tie within 1");
  check(kt_model_scaled_within(r, 0, 1024, 0) == 1, "exact within 0");
  check(kt_model_scaled_within(r, 0, 1026, 1) == 0, "2 off is not within 1");
  check(kt_model_scaled_within(r, 0, 1022, 1) == 0, "-2 off is not within 1");
  check(kt_model_scaled_within(0xFFFFFFFFFFull, -1, 0xFFFFFFFFFFll, 1) == 1,
        "tiny negative term within 1");
}

static void run_sum_case(const char *name, int mode, int64_t old_corr,
                         uint64_t res, uint64_t link_delay, int32_t asym,
                         int64_t expect, int expect_saturated)
{
  uint8_t f[MAX_FRAME];
  uint8_t out[MAX_FRAME];
  frame_spec_t spec = default_spec(L2, 1, 0);
  frame_shape_t s;
  int flags;

  spec.corr = old_corr;
  s = build_frame(f, &spec);
  flags = egress(f, s.len, 5000 + res, 5000, link_delay, asym, mode, 0, 0,
                 out);
  check(((flags & KT_FLAG_SATURATED) != 0) == expect_saturated,
        "%s: flags 0x%x", name, flags);
  check((flags & KT_FLAG_EDITED) != 0, "%s: not edited", name);
  check((int64_t)get64(out + s.p + 8) == expect, "%s: new 0x%llx", name,
        (unsigned long long)get64(out + s.p + 8));
}

static void test_saturation(void)
{
  run_sum_case("sum at max", 1, CORR_MAX - 1000, 1000, 0, 0, CORR_MAX, 0);
  run_sum_case("sum past max", 1, CORR_MAX - 999, 1000, 0, 0, CORR_MAX, 1);
  run_sum_case("old max kept", 1, CORR_MAX, 1000, 0, 0, CORR_MAX, 0);
  run_sum_case("old max, zero delta", 1, CORR_MAX, 0, 0, 0, CORR_MAX, 0);
  run_sum_case("negative old", 1, -5000, 1000, 0, 0, -4000, 0);
  run_sum_case("sum at min", 2, INT64_MIN + 0x80000000ll, 0, 0, INT32_MIN,
               INT64_MIN, 0);
  run_sum_case("sum one below min", 2, INT64_MIN + 0x7FFFFFFFll, 0, 0,
               INT32_MIN, CORR_MAX, 1);
  run_sum_case("sum below min", 2, INT64_MIN + 5, 0, 0, INT32_MIN, CORR_MAX,
               1);
  run_sum_case("p2p sum", 2, 100, NS(10), 0xFFFFFFFFFFull, -7,
               100 + (int64_t)NS(10) + 0xFFFFFFFFFFll - 7, 0);
}

/* Checksum cases: the new checksum computes to 0x0000 */
static void run_zero_result(int encap)
{
  uint8_t f[MAX_FRAME];
  uint8_t out[MAX_FRAME];
  frame_spec_t spec = default_spec(encap, 2, 1);
  frame_shape_t s;
  uint64_t res = NS(777) + 3;
  int raw;
  int word_at;
  int hc;
  int flags;

  s = build_frame(f, &spec);
  flags = egress(f, s.len, res, 0, 0, 0, 1, 0, 0, out);
  raw = checksum_raw(out, s.len, &s, encap);

  /* Move a body word so that the edited frame sums to zero */
  word_at = s.p + 20;
  put16(f + word_at, (int)ones_add((uint32_t)get16(f + word_at), (uint32_t)raw));
  put16(f + s.u + 6, checksum_good(f, s.len, &s, encap));
  hc = get16(f + s.u + 6);
  check(csum_status(f, s.len) == 1, "zero result %d: input not good", encap);

  flags = egress(f, s.len, res, 0, 0, 0, 1, 0, 0, out);
  check(flags & KT_FLAG_EDITED, "zero result %d: not edited", encap);
  check(checksum_raw(out, s.len, &s, encap) == 0,
        "zero result %d: setup does not reach 0x0000", encap);
  check(incremental_raw(hc, get64(f + s.p + 8), get64(out + s.p + 8)) == 0,
        "zero result %d: incremental rule does not reach 0x0000", encap);
  check(get16(out + s.u + 6) == 0xFFFF, "zero result %d: sent 0x%04x", encap,
        get16(out + s.u + 6));
  check(csum_status(out, s.len) == 1, "zero result %d: output not good",
        encap);
}

static void test_checksum_cases(void)
{
  uint8_t f[MAX_FRAME];
  uint8_t out[MAX_FRAME];
  frame_spec_t spec;
  frame_shape_t s;
  int flags;
  int encap;

  run_zero_result(IPV6);
  run_zero_result(IPV4);

  /* IPv4 without checksum */
  spec = default_spec(IPV4, 0, 0);
  spec.csum = CSUM_ZERO;
  spec.corr = 12345;
  s = build_frame(f, &spec);
  check(csum_status(f, s.len) == 0, "IPv4 zero: status");
  flags = egress(f, s.len, NS(50), 0, 0, 0, 1, 0, 0, out);
  check(flags & KT_FLAG_EDITED, "IPv4 zero: not edited");
  check(get16(out + s.u + 6) == 0, "IPv4 zero: sent 0x%04x",
        get16(out + s.u + 6));
  check((int64_t)get64(out + s.p + 8) == 12345 + (int64_t)NS(50),
        "IPv4 zero: correction");

  /* Bad on arrival leaves bad by the same amount */
  for (encap = IPV4; encap <= IPV6; encap++) {
    int before;
    spec = default_spec(encap, 1, 3);
    spec.csum = CSUM_BAD;
    s = build_frame(f, &spec);
    before = csum_error(f, s.len);
    check(csum_status(f, s.len) == 2 && before != 0, "bad %d: status", encap);
    flags = egress(f, s.len, NS(3), 0, 0, 0, 1, 0, 0, out);
    check(flags & KT_FLAG_EDITED, "bad %d: not edited", encap);
    check(csum_error(out, s.len) == before, "bad %d: error 0x%x became 0x%x",
          encap, before, csum_error(out, s.len));
    check(get16(out + s.u + 6) == incremental(get16(f + s.u + 6),
                                              get64(f + s.p + 8),
                                              get64(out + s.p + 8), encap),
          "bad %d: differs from the incremental rule", encap);
  }

  /* UDP length short of the correctionField. The specification edits the
   * checksum anyway, so the error seen over the UDP length changes. */
  for (encap = IPV4; encap <= IPV6; encap++) {
    int adjust;
    for (adjust = -(8 + 44); adjust <= -(44 - 15); adjust += 11) {
      spec = default_spec(encap, 0, 0);
      spec.udp_len_adj = adjust;
      s = build_frame(f, &spec);
      flags = egress(f, s.len, 0x123456789ull, 0, 0, 0, 1, 0, 0, out);
      check(flags & KT_FLAG_EDITED, "short UDP length: not edited");
      check(get16(out + s.u + 6) == incremental(get16(f + s.u + 6),
                                                get64(f + s.p + 8),
                                                get64(out + s.p + 8), encap),
            "short UDP length %d: differs from the incremental rule",
            adjust);
      printf("note: UDP length %d of %d, encap %d: arrival error 0x%04x, "
             "leaving error 0x%04x\n", 8 + 44 + adjust, 8 + 44, encap,
             csum_error(f, s.len), csum_error(out, s.len));
    }
  }
}

static void test_runt_and_range(void)
{
  uint8_t f[MAX_FRAME];
  uint8_t out[MAX_FRAME];
  frame_spec_t spec;
  frame_shape_t s;
  int flags;
  int cut;
  int encap;

  /* Runts of every length inside the header, each encapsulation */
  for (encap = L2; encap <= IPV6; encap++) {
    frame_spec_t base = default_spec(encap, 2, 0);
    for (cut = 1; cut <= 100; cut++) {
      base.cut = cut;
      s = build_frame(f, &base);
      flags = egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out);
      if (cut < s.p + 2) {
        check(flags == 0, "cut %d: 0x%x, expected not PTP", cut, flags);
      } else if (cut < s.p + 16) {
        check(flags == (KT_FLAG_PTP | KT_FLAG_CORRECTED | KT_FLAG_RUNT),
              "cut %d: 0x%x, expected runt", cut, flags);
      } else {
        check(flags == (KT_FLAG_PTP | KT_FLAG_CORRECTED | KT_FLAG_EDITED),
              "cut %d: 0x%x, expected edited", cut, flags);
      }
      if (!(flags & KT_FLAG_EDITED)) {
        check(memcmp(f, out, (size_t)s.len) == 0, "cut %d: frame changed",
              cut);
      }
      check(ingress_class(f, s.len, 1) ==
                (cut < s.p + 2 ? KT_CLASS_DATA : KT_CLASS_EVENT),
            "cut %d: ingress class", cut);
    }
  }

  /* Range limit */
  spec = default_spec(IPV6, 0, 1);
  s = build_frame(f, &spec);
  flags = egress(f, s.len, (1ull << 36) - 1, 0, 0, 0, 1, 0, 0, out);
  check(flags & KT_FLAG_EDITED, "res 2^36-1: 0x%x", flags);
  flags = egress(f, s.len, (1ull << 36) - 100, 0, 0, 0, 1, 100, 0, out);
  check(flags & KT_FLAG_RANGE, "res 2^36 through latency: 0x%x", flags);
  check(memcmp(f, out, (size_t)s.len) == 0, "out of range: frame changed");
  flags = egress(f, s.len, 1000, 1001, 0, 0, 1, 0, 0, out);
  check(flags == (KT_FLAG_PTP | KT_FLAG_CORRECTED | KT_FLAG_RANGE |
                  (1 << KT_FLAG_MSG_SHIFT)),
        "negative residence: 0x%x", flags);
  flags = egress(f, s.len, 1000, 1001, 0, 0, 0, 0, 0, out);
  check(flags == (KT_FLAG_PTP | (1 << KT_FLAG_MSG_SHIFT)),
        "negative residence in bypass: 0x%x", flags);

  /* Runt and out of range together */
  spec = default_spec(L2, 0, 0);
  spec.cut = 29;
  s = build_frame(f, &spec);
  flags = egress(f, s.len, 0, 1, 0, 0, 1, 0, 0, out);
  check(flags == (KT_FLAG_PTP | KT_FLAG_CORRECTED | KT_FLAG_RUNT |
                  KT_FLAG_RANGE),
        "runt out of range: 0x%x", flags);
}

static void test_offsets(void)
{
  /* Offsets of the table in section 4 */
  static const int corr[3][3] = {{22, 26, 30}, {50, 54, 58}, {70, 74, 78}};
  static const int csum[3][3] = {{0, 0, 0}, {40, 44, 48}, {60, 64, 68}};
  static const int beat[3][3] = {{3, 4, 4}, {7, 7, 8}, {9, 10, 10}};
  uint8_t f[MAX_FRAME];
  uint8_t out[MAX_FRAME];
  int encap;
  int vlans;

  for (encap = L2; encap <= IPV6; encap++) {
    for (vlans = 0; vlans < 3; vlans++) {
      frame_spec_t spec = default_spec(encap, vlans, 0);
      frame_shape_t s = build_frame(f, &spec);
      egress(f, s.len, 0, 0, 0, 0, 0, 0, 0, out);
      check(last_corr_offset == corr[encap][vlans] &&
                last_csum_offset == csum[encap][vlans],
            "offsets encap %d tags %d: %d %d", encap, vlans, last_corr_offset,
            last_csum_offset);
      check((corr[encap][vlans] + 7) / 8 == beat[encap][vlans],
            "correction beat encap %d tags %d", encap, vlans);
    }
  }
}

static void test_parser(void)
{
  uint8_t f[MAX_FRAME];
  uint8_t out[MAX_FRAME];
  frame_spec_t spec;
  frame_shape_t s;
  int flags;
  int ptp_flags = KT_FLAG_PTP | KT_FLAG_CORRECTED | KT_FLAG_EDITED;

  /* Three tags */
  spec = default_spec(L2, 2, 0);
  s = build_frame(f, &spec);
  memmove(f + 16, f + 12, (size_t)s.len);
  put16(f + 12, 0x8100);
  put16(f + 14, 5);
  flags = egress(f, s.len + 4, NS(1), 0, 0, 0, 1, 0, 0, out);
  check(flags == 0, "three tags: 0x%x", flags);

  /* IPv4 header length, fragments, protocol */
  spec = default_spec(IPV4, 0, 0);
  s = build_frame(f, &spec);
  check(egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out) == ptp_flags,
        "IPv4 plain");
  f[s.h] = 0x46;
  check(egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out) == 0, "IPv4 IHL 6");
  f[s.h] = 0x45;
  put16(f + s.h + 6, 0x2000);
  check(egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out) == 0, "IPv4 MF");
  check(csum_status(f, s.len) == 0, "IPv4 MF: checksum not checkable");
  put16(f + s.h + 6, 0x0001);
  check(egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out) == 0, "IPv4 offset");
  put16(f + s.h + 6, 0x8000);
  check(egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out) == ptp_flags,
        "IPv4 reserved flag is not checked");
  f[s.h + 9] = 6;
  check(egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out) == 0, "IPv4 TCP");

  /* Ports and version */
  spec = default_spec(IPV6, 1, 0);
  spec.port = 320;
  s = build_frame(f, &spec);
  check(egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out) == ptp_flags,
        "Sync to port 320 is corrected");
  put16(f + s.u + 2, 321);
  check(egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out) == 0, "port 321");
  put16(f + s.u + 2, 319);
  f[s.p + 1] = 0x12;
  check(egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out) == ptp_flags,
        "minorVersionPTP is not checked");
  f[s.p + 1] = 0x01;
  check(egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out) == 0, "version 1");
  f[s.p + 1] = 0x02;
  f[s.h + 6] = 0;
  check(egress(f, s.len, NS(1), 0, 0, 0, 1, 0, 0, out) == 0,
        "IPv6 hop-by-hop header");
}

static void test_modes(void)
{
  /* Expected cell of the delta table: 0 unchanged, 1 scaled, 2 with link */
  static const int cell[4][16] = {
    {0},
    {1, 1, 1, 1},
    {2},
    {0},
  };
  /* Expected ingress class by mode and messageType */
  static const int cls[2][16] = {
    {1, 1, 1, 1, 0, 0, 0, 0, 2, 2, 2, 2, 2, 2, 0, 0},
    {1, 1, 3, 3, 0, 0, 0, 0, 2, 2, 3, 2, 2, 2, 0, 0},
  };
  uint8_t f[MAX_FRAME];
  uint8_t out[MAX_FRAME];
  frame_shape_t s;
  int mode;
  int msg;

  for (mode = 0; mode < 4; mode++) {
    for (msg = 0; msg < 16; msg++) {
      frame_spec_t spec = default_spec((msg + mode) % 3, msg % 3, msg);
      uint64_t res = NS(1234) + 77;
      int64_t old_corr;
      int64_t expect;
      int flags;

      spec.corr = -(int64_t)NS(5);
      s = build_frame(f, &spec);
      flags = egress(f, s.len, res + 40, 40, 0x12345678ull, -99, mode, 0,
                     -12345, out);
      old_corr = (int64_t)get64(f + s.p + 8);
      expect = old_corr;
      if (cell[mode][msg] >= 1) {
        expect += kt_model_scaled(res, -12345);
      }
      if (cell[mode][msg] == 2) {
        expect += 0x12345678ll - 99;
      }
      check(((flags & KT_FLAG_CORRECTED) != 0) == (cell[mode][msg] != 0),
            "mode %d msg %d: flags 0x%x", mode, msg, flags);
      check(((flags >> KT_FLAG_MSG_SHIFT) & 0xF) == msg,
            "mode %d msg %d: message in flags", mode, msg);
      check((int64_t)get64(out + s.p + 8) == expect,
            "mode %d msg %d: correction", mode, msg);
      check(ingress_class(f, s.len, mode) == cls[mode == 2][msg],
            "mode %d msg %d: class %d", mode, msg,
            ingress_class(f, s.len, mode));
    }
  }
}

/* ===========================================================================
 * Random frames
 * ===========================================================================
 */
static int64_t random_corr(void)
{
  switch (rnd(8)) {
    case 0:
      return CORR_MAX - (int64_t)rnd(1u << 20);
    case 1:
      return INT64_MIN + (int64_t)rnd(1u << 20);
    case 2:
      return CORR_MAX;
    case 3:
      return -(int64_t)rnd(1u << 30);
    default:
      return (int64_t)rnd64() >> rnd(64);
  }
}

static void test_random(int count)
{
  uint8_t f[MAX_FRAME];
  uint8_t out[MAX_FRAME];
  int disagree_shown = 0;
  int n;

  for (n = 0; n < count; n++) {
    frame_spec_t spec = default_spec((int)rnd(3), (int)rnd(3), (int)rnd(16));
    frame_shape_t s;
    uint64_t ts = rnd64();
    uint64_t res;
    uint64_t link_delay = rnd64() & 0xFFFFFFFFFFull;
    int32_t asym = (int32_t)rnd64();
    int32_t rr = (int32_t)rnd64();
    uint32_t latency = (uint32_t)rnd(1u << 20);
    int mode = (int)rnd(4);
    int flags;
    int expect_corrected;
    int covered;
    int i;

    if (rnd(2)) {
      spec.port = rnd(2) ? 319 : 320;
    }
    spec.corr = random_corr();
    spec.ptp_len = 16 + (int)rnd(80);
    spec.pad = rnd(4) == 0 ? (int)rnd(20) : 0;
    spec.udp_len_adj = rnd(8) == 0 ? (int)rnd(9) - 4 : 0;
    spec.csum = (int)rnd(spec.encap == IPV4 ? 3 : 2);
    if (rnd(6) == 0) {
      spec.cut = 1 + (int)rnd(120);
    }
    s = build_frame(f, &spec);
    res = rnd(16) == 0 ? rnd64() : rnd64() & ((1ull << (20 + rnd(17))) - 1);
    memset(out, 0xA5, sizeof(out));

    flags = egress(f, s.len, ts + res - latency, ts, link_delay, asym, mode,
                   latency, rr, out);

    /* Flags against the frame as built */
    expect_corrected = s.len >= s.p + 2 &&
                       ((mode == 1 && spec.msg <= 3) ||
                        (mode == 2 && spec.msg == 0));
    check(((flags & KT_FLAG_PTP) != 0) == (s.len >= s.p + 2),
          "random %d: PTP flag 0x%x", n, flags);
    if (flags & KT_FLAG_PTP) {
      check(last_corr_offset == s.p + 8 &&
                last_csum_offset == (s.u < 0 ? 0 : s.u + 6),
            "random %d: offsets %d %d", n, last_corr_offset,
            last_csum_offset);
    } else {
      check(last_corr_offset == 0 && last_csum_offset == 0,
            "random %d: offsets of a frame that is not PTP", n);
    }
    check(((flags & KT_FLAG_CORRECTED) != 0) == expect_corrected,
          "random %d: corrected flag 0x%x", n, flags);
    check(((flags & KT_FLAG_EDITED) != 0) ==
              (expect_corrected && s.len >= s.p + 16 && res < (1ull << 36)),
          "random %d: edited flag 0x%x", n, flags);

    /* Length and untouched bytes */
    check(out[s.len] == 0xA5, "random %d: wrote past the frame", n);
    for (i = 0; i < s.len; i++) {
      int in_corr = i >= s.p + 8 && i < s.p + 16;
      int in_csum = s.u >= 0 && (i == s.u + 6 || i == s.u + 7);
      if (f[i] != out[i] &&
          (!(flags & KT_FLAG_EDITED) || !(in_corr || in_csum))) {
        check(0, "random %d: byte %d changed", n, i);
        break;
      }
    }

    if (!(flags & KT_FLAG_EDITED)) {
      check(memcmp(f, out, (size_t)s.len) == 0, "random %d: not edited but "
            "changed", n);
      continue;
    }

    /* New correctionField */
    {
      int64_t old_corr = (int64_t)get64(f + s.p + 8);
      int64_t new_corr = (int64_t)get64(out + s.p + 8);
      int64_t scaled = kt_model_scaled(res, rr);
      int64_t delta = scaled + (mode == 2 ? (int64_t)link_delay + asym : 0);
      int64_t expect;
      int saturate = (delta > 0 && old_corr > CORR_MAX - delta) ||
                     (delta < 0 && old_corr < INT64_MIN - delta);
      if (old_corr == CORR_MAX || saturate) {
        expect = CORR_MAX;
      } else {
        expect = old_corr + delta;
      }
      check(new_corr == expect, "random %d: correction", n);
      check(((flags & KT_FLAG_SATURATED) != 0) ==
                (saturate && old_corr != CORR_MAX),
            "random %d: saturated flag", n);
      check(kt_model_scaled_within(res, rr, scaled, 1), "random %d: scaled",
            n);
    }

    /* Checksum against the incremental rule and the error invariant */
    if (spec.encap == L2) {
      continue;
    }
    check(get16(out + s.u + 6) ==
              incremental(get16(f + s.u + 6), get64(f + s.p + 8),
                          get64(out + s.p + 8), spec.encap),
          "random %d: checksum 0x%04x, incremental rule 0x%04x", n,
          get16(out + s.u + 6),
          incremental(get16(f + s.u + 6), get64(f + s.p + 8),
                      get64(out + s.p + 8), spec.encap));
    covered = s.u + get16(f + s.u + 4) >= s.p + 16;
    if (covered) {
      check(csum_error(out, s.len) == csum_error(f, s.len),
            "random %d: checksum error 0x%x became 0x%x", n,
            csum_error(f, s.len), csum_error(out, s.len));
    } else if (csum_error(out, s.len) != csum_error(f, s.len) &&
               disagree_shown++ == 0) {
      printf("note: the UDP length stops before the correctionField, so the "
             "error changes (random %d)\n", n);
    }
  }
}

static void test_scaled_random(int count)
{
  int n;
  for (n = 0; n < count; n++) {
    uint64_t res = rnd64() >> rnd(64);
    int32_t rr = (int32_t)rnd64();
    int64_t scaled = kt_model_scaled(res & ((1ull << 36) - 1), rr);
    __extension__ __int128 product = (__int128)(res & ((1ull << 36) - 1)) * rr;
    __extension__ __int128 term = scaled - (int64_t)(res & ((1ull << 36) - 1));
    __extension__ __int128 unit = (__int128)1 << 41;

    /* Round half up: term - 1/2 <= P / 2^41 < term + 1/2 */
    check(term * unit - unit / 2 <= product && product < term * unit + unit / 2,
          "scaled random %d", n);
    check(kt_model_scaled_within(res & ((1ull << 36) - 1), rr, scaled + 2, 1)
              == 0,
          "scaled random %d: +2 passes", n);
  }
}

/* ===========================================================================
 * pcap round trip
 * ===========================================================================
 */
static void test_pcap(const char *path)
{
  uint8_t frames[3][MAX_FRAME];
  int lengths[3] = {60, 1, 1518};
  uint8_t back[MAX_FRAME];
  uint8_t small[64];
  fake_array_t array;
  fake_array_t small_array;
  int handle;
  int len;
  int i;

  for (i = 0; i < 3; i++) {
    int j;
    for (j = 0; j < MAX_FRAME; j++) {
      frames[i][j] = (uint8_t)rnd(256);
    }
  }

  handle = kt_pcap_open_write(path);
  check(handle >= 0, "pcap: open for write");
  for (i = 0; i < 3; i++) {
    array.data = frames[i];
    array.size = MAX_FRAME;
    kt_pcap_write(handle, &array, lengths[i]);
  }
  kt_pcap_close(handle);

  handle = kt_pcap_open_read(path);
  check(handle >= 0, "pcap: open for read");
  array.data = back;
  array.size = MAX_FRAME;
  for (i = 0; i < 3; i++) {
    check(kt_pcap_next(handle, &array, &len) == 1 && len == lengths[i] &&
              memcmp(back, frames[i], (size_t)len) == 0,
          "pcap: frame %d", i);
  }
  check(kt_pcap_next(handle, &array, &len) == 0, "pcap: end");
  kt_pcap_close(handle);

  /* A frame larger than the array is an error, not a short frame */
  printf("test_model: two pcap errors on stderr are expected\n");
  fflush(stdout);
  handle = kt_pcap_open_read(path);
  small_array.data = small;
  small_array.size = (int)sizeof(small);
  check(kt_pcap_next(handle, &small_array, &len) == 1, "pcap: small first");
  check(kt_pcap_next(handle, &small_array, &len) == 1, "pcap: small second");
  check(kt_pcap_next(handle, &small_array, &len) == -1, "pcap: oversize");
  kt_pcap_close(handle);

  check(kt_pcap_open_read("/nonexistent/kt.pcap") == -1, "pcap: missing");
}

/* ===========================================================================
 * Main
 * ===========================================================================
 */
int main(int argc, char **argv)
{
  const char *pcap_path = argc > 1 ? argv[1] : "test_model.pcap";
  uint64_t seed = argc > 2 ? strtoull(argv[2], NULL, 0) : 1;

  rng_state = seed;
  printf("test_model: seed %llu\n", (unsigned long long)seed);

  test_wrap();
  test_rounding();
  test_saturation();
  test_checksum_cases();
  test_runt_and_range();
  test_offsets();
  test_parser();
  test_modes();
  test_random(50000);
  test_scaled_random(50000);
  test_pcap(pcap_path);

  printf("test_model: %d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
