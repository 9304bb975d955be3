/* ===========================================================================
 * kt_model.c : transaction-level reference model and pcap I/O
 * ===========================================================================
 */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "kt_model.h"

__extension__ typedef __int128 kt_i128;
__extension__ typedef unsigned __int128 kt_u128;

#define KT_CORR_MAX    INT64_MAX
#define KT_RANGE_LIMIT (1ULL << 36)
#define KT_RR_FRAC     41
#define KT_LINK_LIMIT  (1ULL << 40)

enum { ENCAP_L2 = 0, ENCAP_IPV4 = 1, ENCAP_IPV6 = 2 };
enum { MODE_BYPASS = 0, MODE_E2E = 1, MODE_P2P = 2 };

typedef struct {
  int ptp;
  int encap;
  int h;     /* first byte after the EtherType */
  int u;     /* UDP header, -1 for L2 */
  int p;     /* PTP header */
  int msg;
} frame_info_t;

/* ===========================================================================
 * Byte access
 * ===========================================================================
 */
static int byte_at(const uint8_t *f, int len, int i)
{
  return (i >= 0 && i < len) ? f[i] : -1;
}

static int be16_at(const uint8_t *f, int len, int i)
{
  if (i < 0 || i + 2 > len) {
    return -1;
  }
  return (f[i] << 8) | f[i + 1];
}

static uint64_t be64_get(const uint8_t *f)
{
  uint64_t value = 0;
  int i;
  for (i = 0; i < 8; i++) {
    value = (value << 8) | f[i];
  }
  return value;
}

static int64_t as_signed64(uint64_t value)
{
  if (value <= (uint64_t)INT64_MAX) {
    return (int64_t)value;
  }
  return -(int64_t)(~value) - 1;
}

static void be64_put(uint8_t *f, uint64_t value)
{
  int i;
  for (i = 7; i >= 0; i--) {
    f[i] = (uint8_t)(value & 0xFF);
    value >>= 8;
  }
}

/* ===========================================================================
 * Parser of section 4
 * ===========================================================================
 */
static void parse_frame(const uint8_t *f, int len, frame_info_t *info)
{
  int vlans = 0;
  int type;
  int h;
  int p;
  int version;

  memset(info, 0, sizeof(*info));
  info->u = -1;

  /* Tags */
  for (;;) {
    type = be16_at(f, len, 12 + 4 * vlans);
    if (type != 0x8100 && type != 0x88A8) {
      break;
    }
    if (vlans == 2) {
      return;
    }
    vlans++;
  }
  if (type < 0) {
    return;
  }
  h = 14 + 4 * vlans;
  info->h = h;

  /* Network and transport headers */
  if (type == 0x88F7) {
    info->encap = ENCAP_L2;
    p = h;
  } else {
    int u;
    if (type == 0x0800) {
      int flags_offset = be16_at(f, len, h + 6);
      if (byte_at(f, len, h) != 0x45 || flags_offset < 0 ||
          (flags_offset & 0x3FFF) != 0 || byte_at(f, len, h + 9) != 17) {
        return;
      }
      info->encap = ENCAP_IPV4;
      u = h + 20;
    } else if (type == 0x86DD) {
      int first = byte_at(f, len, h);
      if (first < 0 || (first >> 4) != 6 || byte_at(f, len, h + 6) != 17) {
        return;
      }
      info->encap = ENCAP_IPV6;
      u = h + 40;
    } else {
      return;
    }
    type = be16_at(f, len, u + 2);
    if (type != 319 && type != 320) {
      return;
    }
    info->u = u;
    p = u + 8;
  }

  /* PTP version 2 */
  version = byte_at(f, len, p + 1);
  if (version < 0 || (version & 0xF) != 2) {
    return;
  }
  info->p = p;
  info->msg = f[p] & 0xF;
  info->ptp = 1;
}

/* ===========================================================================
 * UDP checksum from scratch
 * ===========================================================================
 */
static uint16_t fold16(uint64_t sum)
{
  while (sum >> 16) {
    sum = (sum & 0xFFFF) + (sum >> 16);
  }
  return (uint16_t)sum;
}

static uint16_t ones_add(uint16_t a, uint16_t b)
{
  return fold16((uint64_t)a + b);
}

/* One's-complement sum of the pseudo-header and the UDP datagram. The
 * datagram is taken as the UDP length field gives it, clipped to the bytes
 * present, so a padded frame sums only its datagram and a truncated one sums
 * what arrived. min_end extends the summed bytes (still clipped) when the
 * caller needs a field that the UDP length leaves out. The checksum word is
 * summed only when with_csum is set. */
static uint16_t udp_sum(const uint8_t *f, int len, int encap, int h, int u,
                        int min_end, int with_csum)
{
  uint64_t sum = 0;
  int udp_length = be16_at(f, len, u + 4);
  int end = u + udp_length;
  int i;

  if (end > len) {
    end = len;
  }
  if (min_end > end) {
    end = min_end < len ? min_end : len;
  }

  /* Pseudo-header */
  if (encap == ENCAP_IPV4) {
    for (i = h + 12; i < h + 20; i += 2) {
      sum += (uint64_t)((f[i] << 8) | f[i + 1]);
    }
  } else {
    for (i = h + 8; i < h + 40; i += 2) {
      sum += (uint64_t)((f[i] << 8) | f[i + 1]);
    }
  }
  sum += 17;
  sum += (uint64_t)udp_length;

  /* Datagram, odd tail padded with zero */
  for (i = u; i < end; i += 2) {
    int word = (f[i] << 8) | (i + 1 < end ? f[i + 1] : 0);
    if (i == u + 6 && !with_csum) {
      continue;
    }
    sum += (uint64_t)word;
  }
  return fold16(sum);
}

/* Finds a UDP header for the checksum helpers. Wider than the parser of
 * section 4: any number of tags, IPv4 options, and IPv6 hop-by-hop,
 * destination-options and atomic fragment headers are passed. A fragment or
 * a routing header (pseudo-header destination unknown) gives no UDP. */
static int find_udp(const uint8_t *f, int len, int *encap, int *h, int *u)
{
  int offset = 12;
  int type;
  int hops;

  for (hops = 0; hops < 8; hops++) {
    type = be16_at(f, len, offset);
    if (type != 0x8100 && type != 0x88A8 && type != 0x9100) {
      break;
    }
    offset += 4;
  }
  type = be16_at(f, len, offset);
  *h = offset + 2;

  if (type == 0x0800) {
    int first = byte_at(f, len, *h);
    int flags_offset = be16_at(f, len, *h + 6);
    if (first < 0 || (first >> 4) != 4 || (first & 0xF) < 5 ||
        flags_offset < 0 || (flags_offset & 0x3FFF) != 0 ||
        byte_at(f, len, *h + 9) != 17) {
      return 0;
    }
    *encap = ENCAP_IPV4;
    *u = *h + 4 * (first & 0xF);
  } else if (type == 0x86DD) {
    int first = byte_at(f, len, *h);
    int next = byte_at(f, len, *h + 6);
    int header = *h + 40;
    if (first < 0 || (first >> 4) != 6) {
      return 0;
    }
    for (hops = 0; hops < 8 && next != 17; hops++) {
      if (next == 0 || next == 60) {
        int ext_len = byte_at(f, len, header + 1);
        if (ext_len < 0) {
          return 0;
        }
        next = f[header];
        header += 8 * (ext_len + 1);
      } else if (next == 44) {
        int frag = be16_at(f, len, header + 2);
        if (frag < 0 || (frag & 0xFFF9) != 0) {
          return 0;
        }
        next = f[header];
        header += 8;
      } else {
        return 0;
      }
    }
    if (next != 17) {
      return 0;
    }
    *encap = ENCAP_IPV6;
    *u = header;
  } else {
    return 0;
  }
  return *u + 8 <= len;
}

/* Error of the stored checksum, 0 when good; -1 when there is nothing to
 * check (no UDP, IPv4 zero) */
static int csum_error(const uint8_t *f, int len)
{
  int encap;
  int h;
  int u;
  uint16_t sum;

  if (!find_udp(f, len, &encap, &h, &u)) {
    return -1;
  }
  if (encap == ENCAP_IPV4 && be16_at(f, len, u + 6) == 0) {
    return -1;
  }
  sum = udp_sum(f, len, encap, h, u, 0, 1);
  return sum == 0xFFFF ? 0 : sum;
}

/* ===========================================================================
 * Residence and delta (section 6.3)
 * ===========================================================================
 */
static kt_i128 floor_div_pow2(kt_i128 value, int shift)
{
  kt_i128 divisor = (kt_i128)1 << shift;
  if (value >= 0) {
    return value / divisor;
  }
  return -((-value + divisor - 1) / divisor);
}

static kt_i128 scaled_exact(uint64_t res, int32_t rate_ratio)
{
  kt_i128 product = (kt_i128)res * rate_ratio;
  kt_i128 half = (kt_i128)1 << (KT_RR_FRAC - 1);
  return (kt_i128)res + floor_div_pow2(product + half, KT_RR_FRAC);
}

/* ===========================================================================
 * Open arrays
 * ===========================================================================
 */
static int array_get(const svOpenArrayHandle array, int len, uint8_t *buffer,
                     const char *who)
{
  int size = svSize(array, 1);
  int low = svLow(array, 1);
  int i;

  if (len < 1 || len > size || len > 65535) {
    fprintf(stderr, "%s: length %d does not fit the array of %d bytes\n", who,
            len, size);
    return 0;
  }
  for (i = 0; i < len; i++) {
    buffer[i] = *(const uint8_t *)svGetArrElemPtr1(array, low + i);
  }
  return 1;
}

static void array_put(const svOpenArrayHandle array, int len,
                      const uint8_t *buffer, const char *who)
{
  int size = svSize(array, 1);
  int low = svLow(array, 1);
  int i;

  if (len > size) {
    fprintf(stderr, "%s: %d bytes do not fit the array of %d bytes\n", who,
            len, size);
    len = size;
  }
  for (i = 0; i < len; i++) {
    *(uint8_t *)svGetArrElemPtr1(array, low + i) = buffer[i];
  }
}

/* ===========================================================================
 * Egress (sections 4, 6.3, 6.4, 6.5 and 6.8)
 * ===========================================================================
 */
void kt_model_egress(const svOpenArrayHandle frame, int len,
                     unsigned long long departure, unsigned long long ts,
                     unsigned long long link_delay, int asym,
                     int mode, unsigned int latency, int rate_ratio,
                     const svOpenArrayHandle out_frame, int *flags)
{
  static uint8_t in[65536];
  static uint8_t out[65536];
  frame_info_t info;
  uint64_t res;
  int in_range;
  int corrected;
  int result = 0;

  if (!array_get(frame, len, in, "kt_model_egress")) {
    *flags = KT_FLAG_CALL_ERR;
    return;
  }
  if (mode < 0 || mode > 3 || link_delay >= KT_LINK_LIMIT) {
    fprintf(stderr, "kt_model_egress: mode %d or link delay %llu out of its "
            "field\n", mode, link_delay);
    result |= KT_FLAG_CALL_ERR;
  }
  memcpy(out, in, (size_t)len);
  parse_frame(in, len, &info);

  /* Cell of the delta table */
  corrected = 0;
  if (info.ptp) {
    result |= KT_FLAG_PTP | (info.msg << KT_FLAG_MSG_SHIFT) |
              ((info.p + 8) << KT_FLAG_CORR_SHIFT);
    if (info.encap != ENCAP_L2) {
      result |= (info.u + 6) << KT_FLAG_CSUM_SHIFT;
    }
    corrected = (mode == MODE_E2E && info.msg <= 3) ||
                (mode == MODE_P2P && info.msg == 0);
  }

  /* Residence, modulo 2^64 */
  res = (uint64_t)departure - (uint64_t)ts + (uint64_t)latency;
  in_range = res < KT_RANGE_LIMIT;

  if (corrected) {
    result |= KT_FLAG_CORRECTED;
    if (len < info.p + 16) {
      result |= KT_FLAG_RUNT;
    }
    if (!in_range) {
      result |= KT_FLAG_RANGE;
    }
  }

  if (corrected && !(result & (KT_FLAG_RUNT | KT_FLAG_RANGE))) {
    kt_i128 delta = scaled_exact(res, rate_ratio);
    int64_t old_corr = as_signed64(be64_get(in + info.p + 8));
    int64_t new_corr;
    kt_i128 sum;

    if (mode == MODE_P2P) {
      delta += (kt_i128)link_delay + asym;
    }
    delta = as_signed64((uint64_t)delta);

    /* 65-bit sum and saturation */
    sum = (kt_i128)old_corr + delta;
    if (old_corr == KT_CORR_MAX) {
      new_corr = KT_CORR_MAX;
    } else if (sum < (kt_i128)INT64_MIN || sum > (kt_i128)INT64_MAX) {
      new_corr = KT_CORR_MAX;
      result |= KT_FLAG_SATURATED;
    } else {
      new_corr = (int64_t)sum;
    }
    be64_put(out + info.p + 8, (uint64_t)new_corr);
    result |= KT_FLAG_EDITED;

    /* UDP checksum. The arrival error is measured over the same bytes as
     * the new checksum and added back, so a bad frame stays bad by the same
     * amount. Both sums reach the end of the correctionField even when the
     * UDP length stops short of it, because the incremental rule of the
     * specification always covers those words. */
    if (info.encap != ENCAP_L2) {
      int c = info.u + 6;
      uint16_t stored = (uint16_t)((in[c] << 8) | in[c + 1]);
      if (!(info.encap == ENCAP_IPV4 && stored == 0)) {
        int end = info.p + 16;
        uint16_t arrival = udp_sum(in, len, info.encap, info.h, info.u, end, 1);
        uint16_t error = arrival == 0xFFFF ? 0 : arrival;
        uint16_t fresh = (uint16_t)~udp_sum(out, len, info.encap, info.h,
                                             info.u, end, 0);
        uint16_t sent = ones_add(fresh, error);
        if (sent == 0) {
          sent = 0xFFFF;
        }
        out[c] = (uint8_t)(sent >> 8);
        out[c + 1] = (uint8_t)(sent & 0xFF);
      }
    }
  }

  array_put(out_frame, len, out, "kt_model_egress");
  if (svSize(out_frame, 1) < len) {
    result |= KT_FLAG_CALL_ERR;
  }
  *flags = result;
}

/* ===========================================================================
 * Ingress class (section 5.2)
 * ===========================================================================
 */
int kt_model_ingress_class(const svOpenArrayHandle frame, int len, int mode)
{
  static uint8_t in[65536];
  frame_info_t info;
  int p2p = mode == MODE_P2P;

  if (!array_get(frame, len, in, "kt_model_ingress_class")) {
    return -1;
  }
  parse_frame(in, len, &info);
  if (!info.ptp) {
    return KT_CLASS_DATA;
  }
  switch (info.msg) {
    case 0x0:
    case 0x1:
      return KT_CLASS_EVENT;
    case 0x2:
    case 0x3:
      return p2p ? KT_CLASS_CPU : KT_CLASS_EVENT;
    case 0xA:
      return p2p ? KT_CLASS_CPU : KT_CLASS_GENERAL;
    case 0x8:
    case 0x9:
    case 0xB:
    case 0xC:
    case 0xD:
      return KT_CLASS_GENERAL;
    default:
      return KT_CLASS_DATA;
  }
}

/* ===========================================================================
 * Scaled residence
 * ===========================================================================
 */
long long kt_model_scaled(unsigned long long res, int rate_ratio)
{
  return as_signed64((uint64_t)scaled_exact((uint64_t)res, rate_ratio));
}

int kt_model_scaled_within(unsigned long long res, int rate_ratio,
                           long long observed, int lsb)
{
  /* Everything times 2^41: |observed * 2^41 - (res * 2^41 + res * rr)| */
  kt_i128 exact = ((kt_i128)res << KT_RR_FRAC) + (kt_i128)res * rate_ratio;
  kt_i128 seen = (kt_i128)observed * ((kt_i128)1 << KT_RR_FRAC);
  kt_i128 diff = seen - exact;
  kt_i128 bound = (kt_i128)lsb * ((kt_i128)1 << KT_RR_FRAC);

  if (diff < 0) {
    diff = -diff;
  }
  return lsb >= 0 && diff <= bound;
}

/* ===========================================================================
 * Checksum status
 * ===========================================================================
 */
int kt_model_udp_csum_status(const svOpenArrayHandle frame, int len)
{
  static uint8_t in[65536];
  int error;

  if (!array_get(frame, len, in, "kt_model_udp_csum_status")) {
    return -1;
  }
  error = csum_error(in, len);
  if (error < 0) {
    return 0;
  }
  return error == 0 ? 1 : 2;
}

int kt_model_udp_csum_error(const svOpenArrayHandle frame, int len)
{
  static uint8_t in[65536];
  int error;

  if (!array_get(frame, len, in, "kt_model_udp_csum_error")) {
    return -1;
  }
  error = csum_error(in, len);
  return error < 0 ? 0 : error;
}

/* ===========================================================================
 * pcap files
 * ===========================================================================
 */
#define KT_PCAP_HANDLES 32
#define KT_PCAP_LINK_ETHERNET 1

typedef struct {
  FILE *file;
  int swap;
  int frames;
  char path[256];
} pcap_slot_t;

static pcap_slot_t pcap_slots[KT_PCAP_HANDLES];

static uint32_t le32_get(const uint8_t *b, int swap)
{
  uint32_t value = (uint32_t)b[0] | ((uint32_t)b[1] << 8) |
                   ((uint32_t)b[2] << 16) | ((uint32_t)b[3] << 24);
  if (swap) {
    value = ((value & 0xFF) << 24) | ((value & 0xFF00) << 8) |
            ((value >> 8) & 0xFF00) | (value >> 24);
  }
  return value;
}

static void le32_put(uint8_t *b, uint32_t value)
{
  b[0] = (uint8_t)value;
  b[1] = (uint8_t)(value >> 8);
  b[2] = (uint8_t)(value >> 16);
  b[3] = (uint8_t)(value >> 24);
}

static int pcap_slot_new(FILE *file, const char *path)
{
  int handle;
  for (handle = 0; handle < KT_PCAP_HANDLES; handle++) {
    if (pcap_slots[handle].file == NULL) {
      pcap_slots[handle].file = file;
      pcap_slots[handle].swap = 0;
      pcap_slots[handle].frames = 0;
      snprintf(pcap_slots[handle].path, sizeof(pcap_slots[handle].path), "%s",
               path);
      return handle;
    }
  }
  fprintf(stderr, "kt_pcap: more than %d files open\n", KT_PCAP_HANDLES);
  fclose(file);
  return -1;
}

static pcap_slot_t *pcap_slot(int handle, const char *who)
{
  if (handle < 0 || handle >= KT_PCAP_HANDLES ||
      pcap_slots[handle].file == NULL) {
    fprintf(stderr, "%s: handle %d is not open\n", who, handle);
    return NULL;
  }
  return &pcap_slots[handle];
}

int kt_pcap_open_read(const char *path)
{
  uint8_t header[24];
  uint32_t magic;
  int swap;
  int handle;
  FILE *file = fopen(path, "rb");

  if (file == NULL) {
    fprintf(stderr, "kt_pcap_open_read: cannot open %s\n", path);
    return -1;
  }
  if (fread(header, 1, sizeof(header), file) != sizeof(header)) {
    fprintf(stderr, "kt_pcap_open_read: %s has no pcap header\n", path);
    fclose(file);
    return -1;
  }

  /* Microsecond or nanosecond magic, either byte order */
  magic = le32_get(header, 0);
  if (magic == 0xA1B2C3D4u || magic == 0xA1B23C4Du) {
    swap = 0;
  } else if (magic == 0xD4C3B2A1u || magic == 0x4D3CB2A1u) {
    swap = 1;
  } else {
    fprintf(stderr, "kt_pcap_open_read: %s is not a pcap file\n", path);
    fclose(file);
    return -1;
  }
  if ((le32_get(header + 20, swap) & 0xFFFF) != KT_PCAP_LINK_ETHERNET) {
    fprintf(stderr, "kt_pcap_open_read: %s is not Ethernet\n", path);
    fclose(file);
    return -1;
  }

  handle = pcap_slot_new(file, path);
  if (handle >= 0) {
    pcap_slots[handle].swap = swap;
  }
  return handle;
}

int kt_pcap_next(int handle, const svOpenArrayHandle frame, int *len)
{
  static uint8_t data[65536];
  uint8_t record[16];
  uint32_t captured;
  uint32_t original;
  size_t got;
  pcap_slot_t *slot = pcap_slot(handle, "kt_pcap_next");

  *len = 0;
  if (slot == NULL) {
    return -1;
  }
  got = fread(record, 1, sizeof(record), slot->file);
  if (got == 0 && feof(slot->file)) {
    return 0;
  }
  if (got != sizeof(record)) {
    fprintf(stderr, "kt_pcap_next: %s ends inside record %d\n", slot->path,
            slot->frames);
    return -1;
  }
  captured = le32_get(record + 8, slot->swap);
  original = le32_get(record + 12, slot->swap);

  /* A frame cut by the snap length would be a different frame */
  if (captured != original || captured == 0 || captured > sizeof(data) ||
      captured > (uint32_t)svSize(frame, 1)) {
    fprintf(stderr, "kt_pcap_next: %s record %d has %u of %u bytes, array "
            "holds %d\n", slot->path, slot->frames, captured, original,
            svSize(frame, 1));
    return -1;
  }
  if (fread(data, 1, captured, slot->file) != captured) {
    fprintf(stderr, "kt_pcap_next: %s ends inside record %d\n", slot->path,
            slot->frames);
    return -1;
  }
  array_put(frame, (int)captured, data, "kt_pcap_next");
  slot->frames++;
  *len = (int)captured;
  return 1;
}

void kt_pcap_close(int handle)
{
  pcap_slot_t *slot = pcap_slot(handle, "kt_pcap_close");
  if (slot == NULL) {
    return;
  }
  if (fclose(slot->file) != 0) {
    fprintf(stderr, "kt_pcap_close: error closing %s\n", slot->path);
  }
  slot->file = NULL;
}

int kt_pcap_open_write(const char *path)
{
  uint8_t header[24];
  FILE *file = fopen(path, "wb");

  if (file == NULL) {
    fprintf(stderr, "kt_pcap_open_write: cannot create %s\n", path);
    return -1;
  }
  le32_put(header, 0xA1B2C3D4u);
  header[4] = 2;   /* version 2.4 */
  header[5] = 0;
  header[6] = 4;
  header[7] = 0;
  le32_put(header + 8, 0);
  le32_put(header + 12, 0);
  le32_put(header + 16, 65535);
  le32_put(header + 20, KT_PCAP_LINK_ETHERNET);
  if (fwrite(header, 1, sizeof(header), file) != sizeof(header)) {
    fprintf(stderr, "kt_pcap_open_write: cannot write %s\n", path);
    fclose(file);
    return -1;
  }
  return pcap_slot_new(file, path);
}

void kt_pcap_write(int handle, const svOpenArrayHandle frame, int len)
{
  static uint8_t data[65536];
  uint8_t record[16];
  pcap_slot_t *slot = pcap_slot(handle, "kt_pcap_write");

  if (slot == NULL || !array_get(frame, len, data, "kt_pcap_write")) {
    return;
  }

  /* Record time stamps count frames in microseconds, to stay reproducible */
  le32_put(record, (uint32_t)(slot->frames / 1000000));
  le32_put(record + 4, (uint32_t)(slot->frames % 1000000));
  le32_put(record + 8, (uint32_t)len);
  le32_put(record + 12, (uint32_t)len);
  if (fwrite(record, 1, sizeof(record), slot->file) != sizeof(record) ||
      fwrite(data, 1, (size_t)len, slot->file) != (size_t)len) {
    fprintf(stderr, "kt_pcap_write: cannot write %s\n", slot->path);
    return;
  }
  slot->frames++;
}
