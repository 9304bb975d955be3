#!/usr/bin/env python3
# ============================================================================
# check_pcaps.py : checks egress pcaps with tshark against their sidecars
# ============================================================================
"""Decode every egress pcap below a folder with tshark and compare each frame
with the line the testbench wrote for it in NAME.expect.csv beside NAME.pcap.

Sidecar columns, one header line then one line per frame in pcap order:
  index       frame number in the pcap, from 0
  correction  expected correctionField, signed decimal in 2^-16 ns, or '-'
  checksum    good, bad or none (expected UDP checksum state)
  stomped     1 when the frame left with mac_tx_stomp_o, else 0
"""
import argparse
import csv
import os
import shutil
import subprocess
import sys

HEADER = ["index", "correction", "checksum", "stomped"]
FIELDS = ["frame.number", "ptp.v2.correction.ns", "ptp.v2.correction.subns",
          "udp.checksum.status"]
STATUS_BAD = "0"
STATUS_GOOD = "1"


class CheckError(Exception):
    pass


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def read_sidecar(path):
    if not os.path.isfile(path):
        raise CheckError(f"{path}: missing")
    rows = []
    with open(path, newline="") as handle:
        reader = csv.reader(handle)
        header = next(reader, None)
        if header != HEADER:
            raise CheckError(f"{path}: header {header}, expected {HEADER}")
        for line, row in enumerate(reader, start=2):
            if len(row) != 4:
                raise CheckError(f"{path}:{line}: {len(row)} columns")
            index, correction, checksum, stomped = (cell.strip()
                                                    for cell in row)
            try:
                index = int(index)
                correction = None if correction == "-" else int(correction)
            except ValueError:
                raise CheckError(f"{path}:{line}: cannot parse {row}")
            if index != len(rows):
                raise CheckError(f"{path}:{line}: index {index}, expected "
                                 f"{len(rows)}")
            if correction is not None and \
                    not -(1 << 63) <= correction < (1 << 63):
                raise CheckError(f"{path}:{line}: correction out of 64 bits")
            if checksum not in ("good", "bad", "none"):
                raise CheckError(f"{path}:{line}: checksum '{checksum}'")
            if stomped not in ("0", "1"):
                raise CheckError(f"{path}:{line}: stomped '{stomped}'")
            rows.append((correction, checksum, stomped == "1"))
    return rows


def run_tshark(tshark, path):
    command = [tshark, "-n", "-r", path, "-o", "udp.check_checksum:TRUE",
               "-T", "fields", "-E", "header=n", "-E", "separator=/t",
               "-E", "occurrence=a", "-E", "aggregator=,"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True,
                            check=False)
    if result.returncode != 0:
        raise CheckError(f"{path}: tshark exit {result.returncode}: "
                         f"{result.stderr.strip()}")
    frames = []
    for line in result.stdout.splitlines():
        cells = line.split("\t")
        if len(cells) != len(FIELDS) or cells[0] != str(len(frames) + 1):
            raise CheckError(f"{path}: unparsed tshark line '{line}'")
        frames.append(cells[1:])
    return frames


def decoded_correction(ns_text, subns_text):
    """Rebuild the 64-bit field from tshark's nanoseconds and fraction."""
    if ns_text == "" or subns_text == "":
        return None
    if "," in ns_text or "," in subns_text:
        raise ValueError("more than one correctionField")
    fraction = float(subns_text)
    if not 0.0 <= fraction < 1.0:
        raise ValueError(f"fraction {subns_text}")
    return int(ns_text) * 65536 + round(fraction * 65536)


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def check_frame(expect, decoded):
    """Returns the list of problems of one frame."""
    correction, checksum, _ = expect
    ns_text, subns_text, status_text = decoded
    problems = []

    if correction is not None:
        try:
            seen = decoded_correction(ns_text, subns_text)
        except ValueError as error:
            seen = None
            problems.append(f"correction not parsed ({error})")
        if seen is None:
            if not problems:
                problems.append("tshark shows no correctionField")
        elif seen != correction:
            problems.append(f"correction {seen}, expected {correction}")

    statuses = status_text.split(",") if status_text else []
    if checksum == "good" and (not statuses or
                               any(s != STATUS_GOOD for s in statuses)):
        problems.append(f"UDP checksum status '{status_text}', expected good")
    elif checksum == "bad" and STATUS_GOOD in statuses:
        problems.append("UDP checksum good, expected bad")
    elif checksum == "none" and STATUS_BAD in statuses:
        problems.append("UDP checksum bad, expected none")
    return problems


def check_file(tshark, pcap, sidecar):
    expected = read_sidecar(sidecar)
    decoded = run_tshark(tshark, pcap)
    if len(expected) != len(decoded):
        raise CheckError(f"{pcap}: {len(decoded)} frames, sidecar lists "
                         f"{len(expected)}")
    passed = failed = stomped = 0
    for index, (expect, seen) in enumerate(zip(expected, decoded)):
        if expect[2]:
            stomped += 1
            continue
        problems = check_frame(expect, seen)
        if problems:
            failed += 1
            print(f"{pcap}: frame {index}: {'; '.join(problems)}")
        else:
            passed += 1
    print(f"{pcap}: {len(decoded)} frames, {passed} passed, {failed} failed, "
          f"{stomped} stomped not checked")
    return passed, failed


def find_pcaps(folder):
    pcaps = []
    orphans = []
    for root, _, files in os.walk(folder):
        for name in files:
            path = os.path.join(root, name)
            if name.endswith(".pcap"):
                pcaps.append(path)
            elif name.endswith(".expect.csv"):
                if not os.path.isfile(path[:-len(".expect.csv")] + ".pcap"):
                    orphans.append(path)
    return sorted(pcaps), sorted(orphans)


def main():
    parser = argparse.ArgumentParser(
        description=__doc__, formatter_class=argparse.RawTextHelpFormatter)
    parser.add_argument("folder", nargs="?", default="build/pcap")
    args = parser.parse_args()

    passed = failed = 0
    tshark = shutil.which("tshark")
    if tshark is None:
        print("check_pcaps: tshark not found")
        failed += 1
    elif not os.path.isdir(args.folder):
        print(f"check_pcaps: no folder {args.folder}")
        failed += 1
    else:
        pcaps, orphans = find_pcaps(args.folder)
        for orphan in orphans:
            print(f"{orphan}: sidecar without its pcap")
            failed += 1
        for pcap in pcaps:
            sidecar = pcap[:-len(".pcap")] + ".expect.csv"
            try:
                file_passed, file_failed = check_file(tshark, pcap, sidecar)
            except CheckError as error:
                print(error)
                file_passed, file_failed = 0, 1
            passed += file_passed
            failed += file_failed
        if passed + failed == 0:
            print(f"check_pcaps: no frame checked in {args.folder}")
            failed += 1

    print(f"check_pcaps: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
