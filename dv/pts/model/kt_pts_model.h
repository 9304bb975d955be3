/* ===========================================================================
 * kt_pts_model.h : PCS timestamp reference model for DPI-C
 * ===========================================================================
 */
#ifndef KT_PTS_MODEL_H
#define KT_PTS_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ===========================================================================
 * Stamp flags
 * ===========================================================================
 */
#define KPM_FLAG_LANE4        0x1
#define KPM_FLAG_UNLOCKED     0x2
#define KPM_FLAG_UNCONFIGURED 0x4
#define KPM_FLAG_POINT_ERR    0x8

#define KPM_SLOTS             80
#define KPM_LATENCY           10

/* ===========================================================================
 * Line generator
 * ===========================================================================
 */

/* One generator per direction and line, starting with RS-FEC off, the
 * scrambler on and a marker period of 1024. The handle lives until the
 * process ends. */
void *kpm_line_new(int seed);

/* A mode change takes effect at the next codeword boundary, or at once
 * without RS-FEC. A marker period of 0 or less means no marker slots. */
void kpm_line_mode(void *h, int fec, int scramble, int marker_period);

/* Start block 0x78, 0x33 or 0x66, length bytes after the SFD, the matching
 * terminate block, then idle_blocks idle blocks */
void kpm_line_frame(void *h, int length, int start_type, int idle_blocks);

/* Raw block, payload in the clear */
void kpm_line_block(void *h, int header, unsigned long long clear_payload);

/* Next tap cycle. slot is -1 without RS-FEC, block_id is -1 on a cycle with
 * valid low. */
void kpm_line_next(void *h, svBit *valid, svBitVecVal *header,
                   unsigned long long *payload, svBit *mark, int *slot,
                   long long *block_id);

/* Offset in UI of the first bit of lane 0 or 4 of a block from the nominal
 * first bit of its slot, as placed on the line. Returns KPM_DELTA_UNKNOWN
 * when the block's group is not complete yet, or when the block is older
 * than the last 65,536 blocks. */
#define KPM_DELTA_UNKNOWN (-100000)
int kpm_line_delta(void *h, long long block_id, int lane);

/* Blocks queued and not yet sent */
int kpm_line_pending(void *h);

/* Last complete codeword, one bit per byte, with the kind and the number of
 * writes of every bit. Returns the number of codewords completed so far.
 * Not imported by the DPI package. */
#define KPM_BIT_HEADER  1
#define KPM_BIT_MASK    2
#define KPM_BIT_PAYLOAD 3
#define KPM_BIT_MARKER  4
#define KPM_BIT_PARITY  5
#define KPM_CODEWORD_BITS 5280
long long kpm_line_codeword(void *h, unsigned char *bits, unsigned char *kinds,
                            unsigned char *writes);

/* ===========================================================================
 * Channel predictor
 * ===========================================================================
 */
/* A new or reset channel has the reset configuration, unconfigured */
void *kpm_chan_new(int receive);
void kpm_chan_reset(void *h);
void kpm_chan_config(void *h, int fec, int bypass, int configured);

/* Returns 1 when the cycle holds the point block of a stamped start.
 * point_slot is the count of that cycle, or -1 when the start's
 * configuration has RS-FEC off. */
int kpm_chan_step(void *h, svBit valid, const svBitVecVal *header,
                  unsigned long long payload, svBit mark, svBit align,
                  int phase, int *point_flags, int *point_slot,
                  int *point_lane);

/* Delta of the specification's point offset formula */
int kpm_chan_delta(void *h, int fec, int slot, int lane, int x);

/* Oldest point whose group is complete: its delta by the formula, with x
 * taken from the tap's sync headers. Returns 0 while none is ready. Only the
 * last 64 points are kept. */
int kpm_chan_pop_delta(void *h, int *delta, int *x);

/* Counters in the order STARTS, UNLOCKED, POINT_ERR, MISPLACED, MISSING,
 * BAD_HEADER. STARTS, UNLOCKED and POINT_ERR count at the point block. */
long long kpm_chan_counter(void *h, int index);
void kpm_chan_clear_counters(void *h);

/* Bit 0 slot tracker locked, bit 1 synchronized, bits 14:8 the count */
int kpm_chan_tracker(void *h);

/* Descrambled payload of the last valid slot */
unsigned long long kpm_chan_last_clear(void *h);

/* ===========================================================================
 * Stamp arithmetic and accuracy
 * ===========================================================================
 */
unsigned long long kpm_spec_stamp(int receive, unsigned long long time_value,
                                  int delay, int count);

/* Stamp minus the formula with the exact UI, in LSB */
double kpm_formula_error(int receive, unsigned long long stamp,
                         unsigned long long time_value, int delay, int count);

/* Stamp minus the exact line time of the point bit, in LSB. ppm is taken
 * exactly to 1e-6 ppm. */
double kpm_line_error(int receive, unsigned long long stamp,
                      long long cycle_fs, int delay, int phase, int delta,
                      double ppm);

/* Accuracy budget, in LSB */
double kpm_line_budget(int receive, int count, int delay, double ppm);

#ifdef __cplusplus
}
#endif

#endif
