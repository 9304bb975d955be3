#!/usr/bin/env python3
# ============================================================================
# gen_cases.py : writes the stimulus pcaps with scapy
# ============================================================================
import argparse
import os
import random
import struct

from scapy.layers.inet import ICMP, IP, TCP, UDP, IPOption_Router_Alert
from scapy.layers.inet6 import (IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop)
from scapy.layers.l2 import ARP, Dot1AD, Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import PcapWriter

SEED = 20240611

# ----------------------------------------------------------------------------
# Message types and lengths
# ----------------------------------------------------------------------------
SYNC = 0x0
DELAY_REQ = 0x1
PDELAY_REQ = 0x2
PDELAY_RESP = 0x3
FOLLOW_UP = 0x8
PDELAY_RESP_FOLLOW_UP = 0xA
ANNOUNCE = 0xB

MESSAGES = [SYNC, DELAY_REQ, PDELAY_REQ, PDELAY_RESP, FOLLOW_UP,
            PDELAY_RESP_FOLLOW_UP, ANNOUNCE]

LENGTH = {SYNC: 44, DELAY_REQ: 44, PDELAY_REQ: 54, PDELAY_RESP: 54,
          FOLLOW_UP: 44, 0x9: 54, PDELAY_RESP_FOLLOW_UP: 54, ANNOUNCE: 64,
          0xC: 44, 0xD: 48}

PEER = {PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FOLLOW_UP}

CORR_MAX = 0x7FFF_FFFF_FFFF_FFFF
CORR_MIN = -0x8000_0000_0000_0000

SRC_MAC = "02:4b:54:00:00:01"
L2_MAC = {False: "01:1b:19:00:00:00", True: "01:80:c2:00:00:0e"}
IP4_DST = {False: "224.0.1.129", True: "224.0.0.107"}
IP6_DST = {False: "ff0e::181", True: "ff02::6b"}
IP4_SRC = "192.0.2.10"
IP6_SRC = "2001:db8::10"

ENCAPS = [(encap, tags) for encap in ("l2", "ipv4", "ipv6")
          for tags in (0, 1, 2)]


# ----------------------------------------------------------------------------
# Builders
# ----------------------------------------------------------------------------
def ptp_message(rng, msg, corr, version=2, length=None):
    length = LENGTH.get(msg, 44) if length is None else length
    header = struct.pack(">BBHBBH", (rng.randrange(16) << 4) | msg,
                         version, length, rng.randrange(4), 0,
                         rng.randrange(0x10000) & 0x0603)
    header += struct.pack(">q", corr)
    header += bytes(4)
    header += bytes(rng.randrange(256) for _ in range(10))
    header += struct.pack(">HBb", rng.randrange(0x10000), 5, -3)
    body = bytes(rng.randrange(256) for _ in range(length - len(header)))
    return header + body


def tagged(rng, dst, tags, inner_type, payload, order=None):
    """One tag is a C-tag, two are an S-tag over a C-tag, unless ordered."""
    if order is None:
        order = [[], [Dot1Q], [Dot1AD, Dot1Q]][tags]
    if not order:
        return Ether(dst=dst, src=SRC_MAC, type=inner_type) / payload
    frame = Ether(dst=dst, src=SRC_MAC)
    for index, kind in enumerate(order):
        layer = kind(vlan=rng.randrange(1, 4095), prio=rng.randrange(8))
        if index == len(order) - 1:
            layer.type = inner_type
        frame = frame / layer
    return frame / payload


def ptp_frame(rng, encap, tags, msg, corr, udp_csum=None, order=None,
              version=2, dport=None):
    peer = msg in PEER
    body = Raw(ptp_message(rng, msg, corr, version))
    port = (319 if msg < 8 else 320) if dport is None else dport
    if encap == "l2":
        return tagged(rng, L2_MAC[peer], tags, 0x88F7, body, order)
    udp = UDP(sport=port, dport=port)
    if udp_csum is not None:
        udp.chksum = udp_csum
    if encap == "ipv4":
        inner = IP(src=IP4_SRC, dst=IP4_DST[peer], ttl=1,
                   id=rng.randrange(0x10000),
                   flags="DF" if rng.randrange(2) else 0)
        mac = "01:00:5e:00:00:6b" if peer else "01:00:5e:00:01:81"
        return tagged(rng, mac, tags, 0x0800, inner / udp / body, order)
    inner = IPv6(src=IP6_SRC, dst=IP6_DST[peer], hlim=1)
    mac = "33:33:00:00:00:6b" if peer else "33:33:00:00:01:81"
    return tagged(rng, mac, tags, 0x86DD, inner / udp / body, order)


def finish(frame, pad_to=0):
    data = bytes(frame)
    if len(data) < pad_to:
        data += bytes(pad_to - len(data))
    return data


def corrupt_checksum(data, offset, flip):
    value = struct.unpack_from(">H", data, offset)[0] ^ flip
    return data[:offset] + struct.pack(">H", value) + data[offset + 2:]


def random_corr(rng):
    return rng.randrange(-(1 << 40), 1 << 40)


# ----------------------------------------------------------------------------
# Themes
# ----------------------------------------------------------------------------
def cases_ptp_encaps(rng):
    frames = []
    for encap, tags in ENCAPS:
        for msg in MESSAGES:
            frames.append(finish(ptp_frame(rng, encap, tags, msg,
                                           random_corr(rng))))
    return frames


def cases_nonptp(rng):
    frames = []
    mac = "02:4b:54:00:00:02"

    # ARP, ICMP and other UDP and TCP traffic
    frames.append(finish(Ether(dst="ff:ff:ff:ff:ff:ff", src=SRC_MAC) /
                         ARP(psrc=IP4_SRC, pdst="192.0.2.1",
                             hwsrc=SRC_MAC), 60))
    frames.append(finish(Ether(dst=mac, src=SRC_MAC) /
                         IP(src=IP4_SRC, dst="192.0.2.1") / ICMP() /
                         Raw(b"ping")))
    for port in (53, 123, 318, 321, 1234):
        frames.append(finish(Ether(dst=mac, src=SRC_MAC) /
                             IP(src=IP4_SRC, dst="192.0.2.1") /
                             UDP(sport=319, dport=port) /
                             Raw(ptp_message(rng, SYNC, 0))))
    frames.append(finish(Ether(dst=mac, src=SRC_MAC) /
                         IP(src=IP4_SRC, dst="192.0.2.1") /
                         TCP(sport=40000, dport=319, flags="PA") /
                         Raw(ptp_message(rng, SYNC, 0))))
    frames.append(finish(Ether(dst=mac, src=SRC_MAC) /
                         IPv6(src=IP6_SRC, dst="2001:db8::1") /
                         UDP(sport=5000, dport=5001) / Raw(b"x" * 40)))

    # IPv6 with extension headers before UDP 319
    for ext in (IPv6ExtHdrHopByHop(), IPv6ExtHdrDestOpt()):
        frames.append(finish(Ether(dst="33:33:00:00:01:81", src=SRC_MAC) /
                             IPv6(src=IP6_SRC, dst=IP6_DST[False]) / ext /
                             UDP(sport=319, dport=319) /
                             Raw(ptp_message(rng, SYNC, 1000))))

    # IPv4 with options, and fragments
    frames.append(finish(Ether(dst="01:00:5e:00:01:81", src=SRC_MAC) /
                         IP(src=IP4_SRC, dst=IP4_DST[False],
                            options=[IPOption_Router_Alert()]) /
                         UDP(sport=319, dport=319) /
                         Raw(ptp_message(rng, SYNC, 1000))))
    whole = (IP(src=IP4_SRC, dst=IP4_DST[False], id=0x4B54, flags="MF") /
             UDP(sport=319, dport=319) / Raw(ptp_message(rng, SYNC, 1000)))
    frames.append(finish(Ether(dst="01:00:5e:00:01:81", src=SRC_MAC) /
                         whole))
    frames.append(finish(Ether(dst="01:00:5e:00:01:81", src=SRC_MAC) /
                         IP(src=IP4_SRC, dst=IP4_DST[False], id=0x4B55,
                            frag=6, proto=17) /
                         Raw(bytes(8) + ptp_message(rng, SYNC, 1000))))

    # PTP look-alikes: version 1 and 3, three tags, reserved types
    frames.append(finish(ptp_frame(rng, "ipv4", 0, SYNC, 5, version=1)))
    frames.append(finish(ptp_frame(rng, "l2", 0, SYNC, 5, version=3), 60))
    frames.append(finish(ptp_frame(rng, "l2", 3, SYNC, 5,
                                   order=[Dot1AD, Dot1Q, Dot1Q])))
    frames.append(finish(ptp_frame(rng, "ipv6", 3, SYNC, 5,
                                   order=[Dot1Q, Dot1Q, Dot1Q])))
    for msg in (0x4, 0x5, 0x6, 0x7, 0xE, 0xF):
        frames.append(finish(ptp_frame(rng, "l2", 0, msg, 77), 60))

    # Other EtherTypes, including LLDP
    frames.append(finish(Ether(dst="01:80:c2:00:00:0e", src=SRC_MAC,
                               type=0x88CC) / Raw(bytes(46))))
    frames.append(finish(Ether(dst=mac, src=SRC_MAC, type=0x9000) /
                         Raw(bytes(rng.randrange(256) for _ in range(100)))))
    return frames


def cases_corner(rng):
    frames = []

    # Tiny frames, one byte and upward
    for length in (1, 2, 7, 8, 9, 13, 14, 15, 16, 17):
        full = finish(ptp_frame(rng, "l2", 0, SYNC, 0))
        frames.append(full[:length])

    # Minimum-size frames and the 58-byte untagged Sync
    frames.append(finish(ptp_frame(rng, "l2", 0, SYNC, 100), 60))
    frames.append(finish(ptp_frame(rng, "l2", 0, DELAY_REQ, 100), 60))
    frames.append(finish(ptp_frame(rng, "l2", 0, SYNC, 100)))
    frames.append(finish(ptp_frame(rng, "l2", 0, DELAY_REQ, -100)))
    frames.append(finish(ptp_frame(rng, "l2", 1, SYNC, 100)))
    frames.append(finish(Ether(dst="02:4b:54:00:00:02", src=SRC_MAC,
                               type=0x9000) / Raw(bytes(46))))

    # Runts that end around the correctionField
    for encap, tags in ENCAPS:
        full = finish(ptp_frame(rng, encap, tags, SYNC, 0x0102030405060708))
        p = {"l2": 14, "ipv4": 42, "ipv6": 62}[encap] + 4 * tags
        for end in (p + 1, p + 2, p + 8, p + 12, p + 15, p + 16):
            frames.append(full[:end])

    # Incoming corrections at the edges
    for corr in (-1, CORR_MIN, CORR_MIN + 1, -(1 << 40), CORR_MAX,
                 CORR_MAX - 1, CORR_MAX - (1 << 20), (1 << 62)):
        for encap, tags in (("l2", 0), ("ipv4", 1), ("ipv6", 2)):
            frames.append(finish(ptp_frame(rng, encap, tags, SYNC, corr)))
    frames.append(finish(ptp_frame(rng, "ipv6", 0, DELAY_REQ, CORR_MAX)))

    # IPv4 without UDP checksum
    for tags in (0, 1, 2):
        frames.append(finish(ptp_frame(rng, "ipv4", tags, SYNC,
                                       random_corr(rng), udp_csum=0)))
    frames.append(finish(ptp_frame(rng, "ipv4", 0, PDELAY_RESP,
                                   random_corr(rng), udp_csum=0)))

    # Bad UDP checksums
    for encap, tags in (("ipv4", 0), ("ipv4", 2), ("ipv6", 0), ("ipv6", 1)):
        frame = finish(ptp_frame(rng, encap, tags, SYNC, random_corr(rng)))
        offset = {"ipv4": 40, "ipv6": 60}[encap] + 4 * tags
        frames.append(corrupt_checksum(frame, offset, 0x1234))

    # Trailing pad beyond the UDP datagram, and tag orders
    frames.append(finish(ptp_frame(rng, "ipv4", 0, SYNC, 5)) + bytes(10))
    frames.append(finish(ptp_frame(rng, "ipv6", 1, DELAY_REQ, 5)) +
                  bytes(range(7)))
    for order in ([Dot1Q, Dot1Q], [Dot1Q, Dot1AD], [Dot1AD, Dot1AD]):
        frames.append(finish(ptp_frame(rng, "ipv4", 2, SYNC, 5,
                                       order=order)))

    # Sync to the general port, and Follow_Up to the event port
    frames.append(finish(ptp_frame(rng, "ipv4", 0, SYNC, 5, dport=320)))
    frames.append(finish(ptp_frame(rng, "ipv6", 0, FOLLOW_UP, 5, dport=319)))

    # Long frames
    frames.append(finish(ptp_frame(rng, "ipv4", 1, SYNC, 9)) +
                  bytes(rng.randrange(256) for _ in range(1400)))
    frames.append(finish(Ether(dst="02:4b:54:00:00:02", src=SRC_MAC,
                               type=0x9000) / Raw(bytes(1500))))
    return frames


def cases_mix(rng):
    frames = []
    filler = Ether(dst="02:4b:54:00:00:02", src=SRC_MAC, type=0x9000)
    for _ in range(160):
        pick = rng.randrange(10)
        if pick < 4:
            frames.append(finish(filler / Raw(bytes(46)), 60))
        elif pick < 8:
            encap, tags = ENCAPS[rng.randrange(len(ENCAPS))]
            msg = rng.choice((SYNC, SYNC, DELAY_REQ, PDELAY_REQ, PDELAY_RESP,
                              FOLLOW_UP, ANNOUNCE))
            frames.append(finish(ptp_frame(rng, encap, tags, msg,
                                           random_corr(rng))))
        elif pick < 9:
            length = rng.randrange(61, 400)
            frames.append(finish(filler / Raw(bytes(
                rng.randrange(256) for _ in range(length - 14)))))
        else:
            frames.append(finish(filler / Raw(bytes(1500))))
    return frames


THEMES = {
    "cases_ptp_encaps": cases_ptp_encaps,
    "cases_nonptp": cases_nonptp,
    "cases_corner": cases_corner,
    "cases_mix": cases_mix,
}


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def write_pcap(path, frames):
    # Bytes, not packets, so truncated headers stay as built
    with PcapWriter(path, linktype=1, sync=False) as writer:
        writer.write_header(None)
        for index, data in enumerate(frames):
            writer.write_packet(data, sec=0, usec=index)


def main():
    parser = argparse.ArgumentParser(
        description="Write the stimulus pcaps into OUTDIR.")
    default = os.path.join(os.path.dirname(os.path.abspath(__file__)),
                           "..", "tests", "cases")
    parser.add_argument("outdir", nargs="?", default=default)
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    for name, build in THEMES.items():
        rng = random.Random(f"{SEED}-{name}")
        frames = build(rng)
        path = os.path.join(args.outdir, name + ".pcap")
        write_pcap(path, frames)
        print(f"{path}: {len(frames)} frames")


if __name__ == "__main__":
    main()
