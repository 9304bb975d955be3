/* ===========================================================================
 * kt_pts_model.c : PCS timestamp line, channel and stamp model
 * ===========================================================================
 */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kt_pts_model.h"

__extension__ typedef __int128 kpm_i128;

#define HDR_DATA       1
#define HDR_CTRL       2

#define SYNC_BITS      2
#define SLOT_BITS      66
#define GROUP_BITS     257
#define MESSAGE_BITS   5140
#define CODEWORD_BITS  KPM_CODEWORD_BITS
#define RECORDS        65536
#define DELTA_QUEUE    64

#define UI_CONSTANT    166592671LL   /* UI in 2^-32 ns, rounded */
#define UI_NUM         2097152LL     /* UI is UI_NUM / UI_DEN LSB */
#define UI_DEN         825LL
#define UI_LSB         2542.0024

#define BYTE_PREAMBLE  0x55
#define BYTE_SFD       0xD5

enum { CLASS_C, CLASS_S, CLASS_T, CLASS_D, CLASS_E };
enum { RX_INIT, RX_C, RX_D, RX_T, RX_E };
enum {
  CNT_STARTS,
  CNT_UNLOCKED,
  CNT_POINT_ERR,
  CNT_MISPLACED,
  CNT_MISSING,
  CNT_BAD_HEADER,
  CNT_NUM
};

/* ===========================================================================
 * Random numbers
 * ===========================================================================
 */
static uint64_t next_random(uint64_t *state)
{
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

/* ===========================================================================
 * Scrambler
 * ===========================================================================
 */

/* Both keep the last line bits with the newest in bit 0, so bit 38 is
 * s(i-39) and bit 57 is s(i-58). */
static uint64_t scramble(uint64_t *history, uint64_t clear, int on)
{
  uint64_t out = 0;
  int i;
  for (i = 0; i < 64; i++) {
    uint64_t bit = (clear >> i) & 1;
    if (on) {
      bit ^= ((*history >> 38) ^ (*history >> 57)) & 1;
    }
    *history = (*history << 1) | bit;
    out |= bit << i;
  }
  return out;
}

static uint64_t descramble(uint64_t *history, uint64_t line)
{
  uint64_t out = 0;
  int i;
  for (i = 0; i < 64; i++) {
    uint64_t bit = (line >> i) & 1;
    uint64_t clear = bit ^ (((*history >> 38) ^ (*history >> 57)) & 1);
    *history = (*history << 1) | bit;
    out |= clear << i;
  }
  return out;
}

/* ===========================================================================
 * Line generator
 * ===========================================================================
 */
typedef struct {
  int header;
  uint64_t payload;
} block_t;

typedef struct {
  long long id;
  int delta[2];
  int known;
} record_t;

typedef struct {
  int valid;
  int header;
  uint64_t payload;
  long long id;
} entry_t;

typedef struct {
  uint64_t rng;
  int fec;
  int scramble;
  int marker_period;
  int mode_pending;
  int next_fec;
  int next_scramble;
  int next_marker_period;
  uint64_t scrambler;

  block_t *queue;
  size_t queue_head;
  size_t queue_count;
  size_t queue_size;

  int slot_next;
  long long codeword;
  long long codewords_done;
  long long next_id;
  entry_t group[4];

  unsigned char bits[CODEWORD_BITS];
  unsigned char kinds[CODEWORD_BITS];
  unsigned char writes[CODEWORD_BITS];
  unsigned char last_bits[CODEWORD_BITS];
  unsigned char last_kinds[CODEWORD_BITS];
  unsigned char last_writes[CODEWORD_BITS];

  record_t records[RECORDS];
} line_t;

static void push_block(line_t *line, int header, uint64_t payload)
{
  size_t tail;
  if (line->queue_count == line->queue_size) {
    size_t size = line->queue_size ? 2 * line->queue_size : 1024;
    block_t *queue = (block_t *)malloc(size * sizeof(*queue));
    size_t i;
    if (!queue) {
      fprintf(stderr, "kpm: out of memory\n");
      abort();
    }
    for (i = 0; i < line->queue_count; i++) {
      queue[i] = line->queue[(line->queue_head + i) % line->queue_size];
    }
    free(line->queue);
    line->queue = queue;
    line->queue_head = 0;
    line->queue_size = size;
  }
  tail = (line->queue_head + line->queue_count) % line->queue_size;
  line->queue[tail].header = header;
  line->queue[tail].payload = payload;
  line->queue_count++;
}

static block_t pop_block(line_t *line)
{
  block_t block;
  if (line->queue_count == 0) {
    block.header = HDR_CTRL;
    block.payload = 0x1E;
    return block;
  }
  block = line->queue[line->queue_head];
  line->queue_head = (line->queue_head + 1) % line->queue_size;
  line->queue_count--;
  return block;
}

void *kpm_line_new(int seed)
{
  line_t *line = (line_t *)calloc(1, sizeof(*line));
  if (!line) {
    fprintf(stderr, "kpm: out of memory\n");
    abort();
  }
  line->rng = 0x5EED0000ull ^ (uint64_t)(unsigned)seed;
  line->scramble = 1;
  line->marker_period = 1024;
  line->scrambler = next_random(&line->rng) | 1;
  return line;
}

void kpm_line_mode(void *h, int fec, int scramble, int marker_period)
{
  line_t *line = (line_t *)h;
  line->mode_pending = 1;
  line->next_fec = fec != 0;
  line->next_scramble = scramble != 0;
  line->next_marker_period = marker_period;
}

void kpm_line_frame(void *h, int length, int start_type, int idle_blocks)
{
  line_t *line = (line_t *)h;
  unsigned char bytes[8];
  int filled = 0;
  int left = length;
  int i;

  if (length < 1 || (start_type != 0x78 && start_type != 0x33 &&
                     start_type != 0x66)) {
    fprintf(stderr, "kpm_line_frame: bad frame (length %d, type 0x%x)\n",
            length, start_type);
    return;
  }

  /* Start block */
  if (start_type == 0x78) {
    uint64_t payload = 0x78;
    for (i = 1; i < 7; i++) {
      payload |= (uint64_t)BYTE_PREAMBLE << (8 * i);
    }
    payload |= (uint64_t)BYTE_SFD << 56;
    push_block(line, HDR_CTRL, payload);
  } else {
    /* Lanes 0 to 3 hold idles (0x33) or a sequence ordered set of zeros
     * (0x66), both all-zero bits here. */
    uint64_t payload = (uint64_t)start_type;
    for (i = 5; i < 8; i++) {
      payload |= (uint64_t)BYTE_PREAMBLE << (8 * i);
    }
    push_block(line, HDR_CTRL, payload);
    bytes[0] = BYTE_PREAMBLE;
    bytes[1] = BYTE_PREAMBLE;
    bytes[2] = BYTE_PREAMBLE;
    bytes[3] = BYTE_SFD;
    filled = 4;
  }

  /* Data blocks */
  while (left > 0) {
    bytes[filled++] = (unsigned char)next_random(&line->rng);
    left--;
    if (filled == 8) {
      uint64_t payload = 0;
      for (i = 0; i < 8; i++) {
        payload |= (uint64_t)bytes[i] << (8 * i);
      }
      push_block(line, HDR_DATA, payload);
      filled = 0;
    }
  }

  /* Terminate block with the remaining bytes */
  {
    static const int term_types[8] = {0x87, 0x99, 0xAA, 0xB4,
                                      0xCC, 0xD2, 0xE1, 0xFF};
    uint64_t payload = (uint64_t)term_types[filled];
    for (i = 0; i < filled; i++) {
      payload |= (uint64_t)bytes[i] << (8 * (i + 1));
    }
    push_block(line, HDR_CTRL, payload);
  }

  for (i = 0; i < idle_blocks; i++) {
    push_block(line, HDR_CTRL, 0x1E);
  }
}

void kpm_line_block(void *h, int header, unsigned long long clear_payload)
{
  push_block((line_t *)h, header & 3, clear_payload);
}

int kpm_line_pending(void *h)
{
  return (int)((line_t *)h)->queue_count;
}

static void record_delta(line_t *line, long long id, int delta0, int delta4)
{
  record_t *record = &line->records[id % RECORDS];
  record->id = id;
  record->delta[0] = delta0;
  record->delta[1] = delta4;
  record->known = 1;
}

/* ===========================================================================
 * Codeword framing
 * ===========================================================================
 */
static void put_bit(line_t *line, int position, int value, int kind)
{
  line->bits[position] = (unsigned char)value;
  line->kinds[position] = (unsigned char)kind;
  line->writes[position]++;
}

/* 256b/257b transcoding of one group. An all-data group is a header bit of
 * 1 and the four payloads. Any other group is a header bit of 0, the block
 * mask (1 for data) and the payloads in block order, where the first control
 * block keeps only bits 3:0 of its type field. */
static void place_group(line_t *line, int group)
{
  int base = GROUP_BITS * group;
  int position = base;
  int first_control = -1;
  int block;
  int bit;

  if (!line->group[0].valid) {
    for (bit = 0; bit < GROUP_BITS; bit++) {
      put_bit(line, base + bit, (int)(next_random(&line->rng) & 1),
              KPM_BIT_MARKER);
    }
    return;
  }

  for (block = 0; block < 4; block++) {
    if (line->group[block].header != HDR_DATA && first_control < 0) {
      first_control = block;
    }
  }

  if (first_control < 0) {
    put_bit(line, position++, 1, KPM_BIT_HEADER);
  } else {
    put_bit(line, position++, 0, KPM_BIT_HEADER);
    for (block = 0; block < 4; block++) {
      put_bit(line, position++, line->group[block].header == HDR_DATA,
              KPM_BIT_MASK);
    }
  }

  for (block = 0; block < 4; block++) {
    const entry_t *entry = &line->group[block];
    int where[64];
    int slot = 4 * group + block;
    for (bit = 0; bit < 64; bit++) {
      if (block == first_control && bit >= 4 && bit < 8) {
        where[bit] = -1;
        continue;
      }
      where[bit] = position;
      put_bit(line, position++, (int)((entry->payload >> bit) & 1),
              KPM_BIT_PAYLOAD);
    }
    record_delta(line, entry->id, where[0] - SLOT_BITS * slot,
                 where[32] - SLOT_BITS * slot);
  }

  if (position != base + GROUP_BITS) {
    fprintf(stderr, "kpm: group %d took %d bits\n", group, position - base);
    abort();
  }
}

/* Parity contents are free, so a fold of the message stands in for RS. */
static void place_parity(line_t *line)
{
  int parity[CODEWORD_BITS - MESSAGE_BITS];
  int bit;
  memset(parity, 0, sizeof(parity));
  for (bit = 0; bit < MESSAGE_BITS; bit++) {
    parity[bit % (CODEWORD_BITS - MESSAGE_BITS)] ^= line->bits[bit];
  }
  for (bit = MESSAGE_BITS; bit < CODEWORD_BITS; bit++) {
    put_bit(line, bit, parity[bit - MESSAGE_BITS], KPM_BIT_PARITY);
  }
}

long long kpm_line_codeword(void *h, unsigned char *bits, unsigned char *kinds,
                            unsigned char *writes)
{
  line_t *line = (line_t *)h;
  if (bits) {
    memcpy(bits, line->last_bits, CODEWORD_BITS);
  }
  if (kinds) {
    memcpy(kinds, line->last_kinds, CODEWORD_BITS);
  }
  if (writes) {
    memcpy(writes, line->last_writes, CODEWORD_BITS);
  }
  return line->codewords_done;
}

/* ===========================================================================
 * Tap cycles
 * ===========================================================================
 */
void kpm_line_next(void *h, svBit *valid, svBitVecVal *header,
                   unsigned long long *payload, svBit *mark, int *slot,
                   long long *block_id)
{
  line_t *line = (line_t *)h;
  entry_t entry;
  int count;
  int marker;

  /* Mode change at a codeword boundary */
  if (line->mode_pending && (!line->fec || line->slot_next == 0)) {
    if (!line->fec && line->next_fec) {
      line->slot_next = 0;
      line->codeword = 0;
    }
    line->fec = line->next_fec;
    line->scramble = line->next_scramble;
    line->marker_period = line->next_marker_period;
    line->mode_pending = 0;
  }

  count = line->fec ? line->slot_next : -1;
  marker = line->fec && count < 4 && line->marker_period > 0 &&
           line->codeword % line->marker_period == 0;

  if (marker) {
    entry.valid = 0;
    entry.header = 0;
    entry.payload = 0;
    entry.id = -1;
  } else {
    block_t block = pop_block(line);
    entry.valid = 1;
    entry.header = block.header;
    entry.payload = scramble(&line->scrambler, block.payload, line->scramble);
    entry.id = line->next_id++;
    line->records[entry.id % RECORDS].id = -1;
  }

  if (!line->fec) {
    record_delta(line, entry.id, SYNC_BITS, SYNC_BITS + 32);
  } else {
    if (count == 0) {
      memset(line->writes, 0, sizeof(line->writes));
      memset(line->kinds, 0, sizeof(line->kinds));
    }
    line->group[count % 4] = entry;
    if (count % 4 == 3) {
      place_group(line, count / 4);
    }
    if (count == KPM_SLOTS - 1) {
      place_parity(line);
      memcpy(line->last_bits, line->bits, CODEWORD_BITS);
      memcpy(line->last_kinds, line->kinds, CODEWORD_BITS);
      memcpy(line->last_writes, line->writes, CODEWORD_BITS);
      line->codeword++;
      line->codewords_done++;
    }
    line->slot_next = (count + 1) % KPM_SLOTS;
  }

  *valid = (svBit)entry.valid;
  *header = (svBitVecVal)entry.header;
  *payload = entry.payload;
  *mark = (svBit)(count == 0);
  *slot = count;
  *block_id = entry.id;
}

int kpm_line_delta(void *h, long long block_id, int lane)
{
  line_t *line = (line_t *)h;
  const record_t *record;
  if (block_id < 0 || (lane != 0 && lane != 4)) {
    return KPM_DELTA_UNKNOWN;
  }
  record = &line->records[block_id % RECORDS];
  if (record->id != block_id || !record->known) {
    return KPM_DELTA_UNKNOWN;
  }
  return record->delta[lane / 4];
}

/* ===========================================================================
 * Channel predictor
 * ===========================================================================
 */
typedef struct {
  int lane;
  int fec;
  int bypass;
  int configured;
  int fresh;
  int align;
} start_t;

typedef struct {
  int fec;
  int lane;
  int slot;
  int remaining;
  int control_before;
  int control_after;
} point_t;

typedef struct {
  int receive;
  int fec;
  int bypass;
  int configured;

  uint64_t history;
  int fresh;
  uint64_t last_clear;

  int synchronized;
  int locked;
  int count;

  int state;
  int terminate_pending;

  int start_pending;
  start_t start;

  int recent_valid[3];
  int recent_header[3];

  point_t points[DELTA_QUEUE];
  int point_head;
  int point_count;

  long long counters[CNT_NUM];
} chan_t;

static void chan_clear(chan_t *chan)
{
  int receive = chan->receive;
  memset(chan, 0, sizeof(*chan));
  chan->receive = receive;
  chan->fresh = 1;
  chan->state = RX_INIT;
}

void *kpm_chan_new(int receive)
{
  chan_t *chan = (chan_t *)calloc(1, sizeof(*chan));
  if (!chan) {
    fprintf(stderr, "kpm: out of memory\n");
    abort();
  }
  chan->receive = receive != 0;
  chan_clear(chan);
  return chan;
}

void kpm_chan_reset(void *h)
{
  chan_clear((chan_t *)h);
}

void kpm_chan_config(void *h, int fec, int bypass, int configured)
{
  chan_t *chan = (chan_t *)h;
  fec = fec != 0;
  bypass = bypass != 0;
  if (fec != chan->fec) {
    chan->synchronized = 0;
    chan->locked = 0;
  }
  if (bypass != chan->bypass) {
    chan->history = 0;
    chan->fresh = 1;
  }
  chan->fec = fec;
  chan->bypass = bypass;
  chan->configured = configured != 0;
}

static void count_event(chan_t *chan, int index)
{
  if (chan->counters[index] < 0xFFFFFFFFLL) {
    chan->counters[index]++;
  }
}

static int block_class(int header, int type)
{
  if (header == HDR_DATA) {
    return CLASS_D;
  }
  if (header != HDR_CTRL) {
    return CLASS_E;
  }
  switch (type) {
  case 0x1E: case 0x2D: case 0x4B: case 0x55:
    return CLASS_C;
  case 0x33: case 0x66: case 0x78:
    return CLASS_S;
  case 0x87: case 0x99: case 0xAA: case 0xB4:
  case 0xCC: case 0xD2: case 0xE1: case 0xFF:
    return CLASS_T;
  default:
    return CLASS_E;
  }
}

/* Receive state table. A T in RX_D or RX_E waits for the class of the next
 * decoded slot, which is resolved before that slot moves the state, so a
 * start right after a T is decided in its own cycle. */
static int decode_slot(chan_t *chan, int kind)
{
  if (chan->terminate_pending) {
    chan->state = (kind == CLASS_C || kind == CLASS_S) ? RX_T : RX_E;
    chan->terminate_pending = 0;
  }

  switch (chan->state) {
  case RX_INIT:
  case RX_C:
  case RX_T:
    if (kind == CLASS_C) {
      chan->state = RX_C;
    } else if (kind == CLASS_S) {
      chan->state = RX_D;
      return 1;
    } else {
      chan->state = RX_E;
    }
    break;
  case RX_D:
    if (kind == CLASS_D) {
      chan->state = RX_D;
    } else if (kind == CLASS_T) {
      chan->terminate_pending = 1;
    } else {
      chan->state = RX_E;
    }
    break;
  default:
    if (kind == CLASS_C) {
      chan->state = RX_C;
    } else if (kind == CLASS_D) {
      chan->state = RX_D;
    } else if (kind == CLASS_T) {
      chan->terminate_pending = 1;
    } else {
      chan->state = RX_E;
    }
    break;
  }
  return 0;
}

static void track_slot(chan_t *chan, int mark, int align)
{
  int would = (chan->count + 1) % KPM_SLOTS;

  if (!chan->fec || !align) {
    chan->synchronized = 0;
    chan->locked = 0;
    chan->count = would;
    return;
  }

  if (mark) {
    if (!chan->synchronized) {
      chan->synchronized = 1;
      chan->locked = 0;
    } else if (would == 0) {
      chan->locked = 1;
    } else {
      count_event(chan, CNT_MISPLACED);
      chan->locked = 0;
    }
    chan->count = 0;
    return;
  }

  chan->count = would;
  if (chan->synchronized && would == 0) {
    count_event(chan, CNT_MISSING);
    chan->locked = 0;
  }
}

int kpm_chan_delta(void *h, int fec, int slot, int lane, int x)
{
  int group = slot / 4;
  int block = slot % 4;
  (void)h;
  if (!fec) {
    return 2 + 8 * lane;
  }
  return 1 + 8 * lane + 4 * x - 7 * group - 2 * block;
}

int kpm_chan_step(void *h, svBit valid, const svBitVecVal *header,
                  unsigned long long payload, svBit mark, svBit align,
                  int phase, int *point_flags, int *point_slot,
                  int *point_lane)
{
  chan_t *chan = (chan_t *)h;
  int sync_header = (int)(*header & 3);
  uint64_t clear = payload;
  int fresh = chan->fresh;
  int control = valid && sync_header != HDR_DATA;
  int is_point = 0;
  int start = 0;
  int i;
  (void)phase;

  *point_flags = 0;
  *point_slot = -1;
  *point_lane = 0;

  /* Descrambler, cleared after the slot of a cycle with alignment low */
  if (valid) {
    uint64_t line_bits = descramble(&chan->history, payload);
    if (!chan->bypass) {
      clear = line_bits;
    }
    chan->last_clear = clear;
    chan->fresh = 0;
  }
  if (!align) {
    chan->history = 0;
    chan->fresh = 1;
  }

  track_slot(chan, mark, align);

  /* Groups of earlier points */
  for (i = 0; i < chan->point_count; i++) {
    point_t *point = &chan->points[(chan->point_head + i) % DELTA_QUEUE];
    if (point->remaining > 0) {
      point->control_after |= control;
      point->remaining--;
    }
  }

  /* Point block of the pending start */
  if (valid && chan->start_pending) {
    const start_t *s = &chan->start;
    int flags = s->lane ? KPM_FLAG_LANE4 : 0;
    if ((s->fec && !chan->locked) || !s->align || !align ||
        (s->fresh && !s->bypass)) {
      flags |= KPM_FLAG_UNLOCKED;
    }
    if (!s->configured) {
      flags |= KPM_FLAG_UNCONFIGURED;
    }
    if (sync_header != HDR_DATA) {
      flags |= KPM_FLAG_POINT_ERR;
    }
    *point_flags = flags;
    *point_slot = s->fec ? chan->count : -1;
    *point_lane = s->lane;
    is_point = 1;
    chan->start_pending = 0;

    count_event(chan, CNT_STARTS);
    if (flags & KPM_FLAG_UNLOCKED) {
      count_event(chan, CNT_UNLOCKED);
    }
    if (flags & KPM_FLAG_POINT_ERR) {
      count_event(chan, CNT_POINT_ERR);
    }

    {
      point_t *point;
      int block = chan->count % 4;
      if (chan->point_count == DELTA_QUEUE) {
        chan->point_head = (chan->point_head + 1) % DELTA_QUEUE;
        chan->point_count--;
      }
      point = &chan->points[(chan->point_head + chan->point_count) % DELTA_QUEUE];
      point->fec = s->fec;
      point->lane = s->lane;
      point->slot = chan->count;
      point->remaining = s->fec ? 3 - block : 0;
      point->control_before = control;
      for (i = 0; i < block; i++) {
        point->control_before |=
            chan->recent_valid[i] && chan->recent_header[i] != HDR_DATA;
      }
      point->control_after = 0;
      chan->point_count++;
    }
  }

  /* Start detection and the receive decoder */
  if (valid && align && (sync_header == 0 || sync_header == 3)) {
    count_event(chan, CNT_BAD_HEADER);
  }
  if (chan->receive) {
    if (!align) {
      chan->state = RX_INIT;
      chan->terminate_pending = 0;
    } else if (valid) {
      start = decode_slot(chan, block_class(sync_header, (int)(clear & 0xFF)));
    }
  } else {
    start = valid && block_class(sync_header, (int)(clear & 0xFF)) == CLASS_S;
  }

  if (start) {
    int type = (int)(clear & 0xFF);
    chan->start_pending = 1;
    chan->start.lane = type == 0x78 ? 0 : 4;
    chan->start.fec = chan->fec;
    chan->start.bypass = chan->bypass;
    chan->start.configured = chan->configured;
    chan->start.fresh = fresh;
    chan->start.align = align;
  }

  for (i = 2; i > 0; i--) {
    chan->recent_valid[i] = chan->recent_valid[i - 1];
    chan->recent_header[i] = chan->recent_header[i - 1];
  }
  chan->recent_valid[0] = valid;
  chan->recent_header[0] = sync_header;

  return is_point;
}

int kpm_chan_pop_delta(void *h, int *delta, int *x)
{
  chan_t *chan = (chan_t *)h;
  point_t *point;
  if (chan->point_count == 0) {
    return 0;
  }
  point = &chan->points[chan->point_head];
  if (point->remaining > 0) {
    return 0;
  }
  *x = point->fec && !point->control_before && point->control_after;
  *delta = kpm_chan_delta(h, point->fec, point->slot, point->lane, *x);
  chan->point_head = (chan->point_head + 1) % DELTA_QUEUE;
  chan->point_count--;
  return 1;
}

long long kpm_chan_counter(void *h, int index)
{
  chan_t *chan = (chan_t *)h;
  if (index < 0 || index >= CNT_NUM) {
    return -1;
  }
  return chan->counters[index];
}

void kpm_chan_clear_counters(void *h)
{
  memset(((chan_t *)h)->counters, 0, sizeof(((chan_t *)h)->counters));
}

int kpm_chan_tracker(void *h)
{
  chan_t *chan = (chan_t *)h;
  return chan->locked | (chan->synchronized << 1) | (chan->count << 8);
}

unsigned long long kpm_chan_last_clear(void *h)
{
  return ((chan_t *)h)->last_clear;
}

/* ===========================================================================
 * Stamp arithmetic
 * ===========================================================================
 */
static kpm_i128 floor_div(kpm_i128 value, kpm_i128 divisor)
{
  kpm_i128 quotient = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) {
    quotient--;
  }
  return quotient;
}

static long long as_signed(unsigned long long value)
{
  if (value <= (unsigned long long)INT64_MAX) {
    return (long long)value;
  }
  return -(long long)(~value) - 1;
}

static double ratio(kpm_i128 numerator, kpm_i128 denominator)
{
  kpm_i128 whole = floor_div(numerator, denominator);
  kpm_i128 rest = numerator - whole * denominator;
  return (double)whole + (double)rest / (double)denominator;
}

unsigned long long kpm_spec_stamp(int receive, unsigned long long time_value,
                                  int delay, int count)
{
  kpm_i128 term = floor_div((kpm_i128)count * UI_CONSTANT + 32768, 65536);
  kpm_i128 offset = (receive ? -(kpm_i128)delay : (kpm_i128)delay) + term;
  return time_value + (unsigned long long)(long long)offset;
}

double kpm_formula_error(int receive, unsigned long long stamp,
                         unsigned long long time_value, int delay, int count)
{
  kpm_i128 difference = as_signed(stamp - time_value);
  kpm_i128 delay_term = receive ? -(kpm_i128)delay : (kpm_i128)delay;
  kpm_i128 numerator = (difference - delay_term) * UI_DEN -
                       (kpm_i128)count * UI_NUM;
  return ratio(numerator, UI_DEN);
}

/* Over the denominator UI_DEN * 1e18: the time bus term has 1e6 below it,
 * the UI UI_DEN and the ppm factor 1e12. */
double kpm_line_error(int receive, unsigned long long stamp,
                      long long cycle_fs, int delay, int phase, int delta,
                      double ppm)
{
  const kpm_i128 million = 1000000;
  const kpm_i128 tera = (kpm_i128)1000000 * 1000000;
  const kpm_i128 denominator = UI_DEN * million * tera;
  kpm_i128 scaled = (kpm_i128)cycle_fs * 65536;
  kpm_i128 whole = floor_div(scaled, million);
  kpm_i128 rest = scaled - whole * million;
  kpm_i128 difference = as_signed(stamp - (unsigned long long)(long long)whole);
  kpm_i128 micro_ppm = (kpm_i128)llround(ppm * 1e6);
  kpm_i128 numerator = difference * denominator - rest * UI_DEN * tera;

  if (receive) {
    kpm_i128 term = -(kpm_i128)delay * UI_DEN +
                    (kpm_i128)(delta - phase) * UI_NUM;
    numerator -= term * million * (tera + micro_ppm);
  } else {
    numerator -= (kpm_i128)delay * denominator +
                 (kpm_i128)(phase + delta) * UI_NUM * million * tera;
  }
  return ratio(numerator, denominator);
}

double kpm_line_budget(int receive, int count, int delay, double ppm)
{
  double magnitude = (double)llabs((long long)count) * UI_LSB +
                     (double)llabs((long long)delay);
  (void)receive;
  return 0.51 + 1.0 + fabs(ppm) * 1e-6 * magnitude;
}
