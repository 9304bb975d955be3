/* ===========================================================================
 * kt_model.h : reference model and pcap functions for DPI-C
 * ===========================================================================
 */
#ifndef KT_MODEL_H
#define KT_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ===========================================================================
 * Egress flags
 * ===========================================================================
 */
#define KT_FLAG_PTP        0x001   /* recognized as PTP (section 4) */
#define KT_FLAG_CORRECTED  0x002   /* non-bypass cell of the delta table */
#define KT_FLAG_EDITED     0x004
#define KT_FLAG_RUNT       0x008
#define KT_FLAG_RANGE      0x010   /* corrected, residence out of range, stomp */
#define KT_FLAG_SATURATED  0x020
#define KT_FLAG_MSG_SHIFT  8       /* bits 11:8 messageType, zero when not PTP */
#define KT_FLAG_MSG_MASK   0xF00
#define KT_FLAG_CORR_SHIFT 16      /* bits 22:16 first correctionField byte */
#define KT_FLAG_CORR_MASK  0x7F0000
#define KT_FLAG_CSUM_SHIFT 24      /* bits 30:24 first UDP checksum byte */
#define KT_FLAG_CSUM_MASK  0x7F000000
#define KT_FLAG_CALL_ERR   (int)0x80000000u   /* bad arguments, see stderr */

/* Ingress classes, as kt_class_e */
#define KT_CLASS_DATA      0
#define KT_CLASS_EVENT     1
#define KT_CLASS_GENERAL   2
#define KT_CLASS_CPU       3

/* ===========================================================================
 * Model
 * ===========================================================================
 */

/* Expected egress frame. out_frame must hold len bytes. A runt that is also
 * out of range gets both KT_FLAG_RUNT and KT_FLAG_RANGE. The field offsets
 * are given for every PTP frame, whether or not the frame holds the field,
 * and are zero when there is no such field. */
void kt_model_egress(const svOpenArrayHandle frame, int len,
                     unsigned long long departure, unsigned long long ts,
                     unsigned long long link_delay, int asym,
                     int mode, unsigned int latency, int rate_ratio,
                     const svOpenArrayHandle out_frame, int *flags);

/* Class carried on the last beat toward the fabric */
int kt_model_ingress_class(const svOpenArrayHandle frame, int len, int mode);

/* res + floor((res * rr + 2^40) / 2^41), low 64 bits */
long long kt_model_scaled(unsigned long long res, int rate_ratio);

/* 1 when |observed - res * (1 + rr / 2^41)| <= lsb, exact, else 0 */
int kt_model_scaled_within(unsigned long long res, int rate_ratio,
                           long long observed, int lsb);

/* 0 no checkable UDP checksum (not UDP, IPv4 zero, fragment, routing
 * header), 1 good, 2 bad */
int kt_model_udp_csum_status(const svOpenArrayHandle frame, int len);

/* Stored checksum minus the correct one in one's complement, normalized to
 * 0x0000..0xFFFE, so 0 when good or not checkable */
int kt_model_udp_csum_error(const svOpenArrayHandle frame, int len);

/* ===========================================================================
 * pcap files (Ethernet, no FCS)
 * ===========================================================================
 */

/* Handle, or -1 */
int kt_pcap_open_read(const char *path);

/* 1 frame read, 0 end of file, -1 read error or frame larger than frame[] */
int kt_pcap_next(int handle, const svOpenArrayHandle frame, int *len);

void kt_pcap_close(int handle);

/* Handle, or -1 */
int kt_pcap_open_write(const char *path);

void kt_pcap_write(int handle, const svOpenArrayHandle frame, int len);

#ifdef __cplusplus
}
#endif

#endif
