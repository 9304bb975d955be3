#!/usr/bin/env python3
# ============================================================================
# coverage.py : merges Verilator coverage and checks the RTL figures
# ============================================================================
"""Merge the coverage files of the passing runs, fold every point onto its
source location and check the RTL against the coverage target.

Verilator names each point by testbench hierarchy and by the path that it read
the source under, so one RTL line read by two testbenches shows up as two
points. Points are folded onto file, line, column, kind and name, and a folded
point is hit when any run hit it. Waivers are described in their own file.
"""
import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' ([0-9]+)$")
SUMMARY_ROW = re.compile(r"^\s*(line|branch|user)\s*:\s*[0-9.]+%\s*\(\s*([0-9]+)/\s*([0-9]+)\)")
COUNTED = ("line", "branch")
LOGIC = re.compile(r"^\s*(always(_ff|_comb|_latch)?|initial|function|task)\b")
COVERS = ("user", "covergroup")


# ============================================================================
# Coverage files
# ============================================================================
def read_points(path):
    """Returns {key fields: count} of one coverage file, or raises on a bad line."""
    points = {}
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0] != HEADER:
        raise ValueError(f"{path}: not a Verilator coverage file")
    for number, text in enumerate(lines[1:], start=2):
        match = POINT.match(text)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = {}
        for part in match.group(1).split("\x01")[1:]:
            name, sep, value = part.partition("\x02")
            if not sep:
                raise ValueError(f"{path}:{number}: unparsed key")
            fields[name] = value
        for name in ("f", "l", "t"):
            if name not in fields:
                raise ValueError(f"{path}:{number}: no '{name}' field")
        points[tuple(fields.items())] = int(match.group(2))
    return points


def fold(points):
    """Folds points onto their source location across testbenches and paths."""
    folded = defaultdict(int)
    for key, count in points.items():
        fields = dict(key)
        fields["f"] = os.path.normpath(fields["f"])
        module = fields.get("page", "").partition("/")[2].split("__")[0]
        fields["page"] = fields.get("page", "").partition("/")[0] + "/" + module
        fields["h"] = module
        folded[tuple(sorted(fields.items()))] += count
    return folded


def write_points(path, points):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(HEADER + "\n")
        for key, count in sorted(points.items()):
            text = "".join(f"\x01{name}\x02{value}" for name, value in key)
            handle.write(f"C '{text}' {count}\n")


# ============================================================================
# Waivers
# ============================================================================
def read_waivers(path):
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            kinds = set(fields[1].replace(" ", "").split(",")) if len(fields) == 4 else set()
            if len(fields) != 4 or not fields[3] or not kinds or not kinds <= set(COUNTED):
                raise ValueError(f"{path}:{number}: expected 'file | kinds | text | reason'")
            pattern = fields[2]
            if len(pattern) > 2 and pattern.startswith("/") and pattern.endswith("/"):
                search = re.compile(pattern[1:-1]).search
            else:
                search = lambda line, text=pattern: text in line
            waivers.append({"where": f"{path}:{number}", "glob": fields[0], "kinds": kinds,
                            "search": search, "reason": fields[3], "points": 0})
    return waivers


def waived_lines(waiver, lines):
    """Line numbers of one file that a waiver covers."""
    covered = set()
    depth = 0
    opened = False
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if opened:
            covered.add(number)
            if re.match(r"`if(n?)def\b", stripped):
                depth += 1
            elif stripped.startswith("`endif"):
                depth -= 1
                opened = depth > 0
        elif waiver["search"](text):
            covered.add(number)
            if re.match(r"`if(n?)def\b", stripped):
                opened, depth = True, 1
    return covered


# ============================================================================
# Checks
# ============================================================================
def summary_counts(tool_output):
    counts = {}
    for text in tool_output.splitlines():
        match = SUMMARY_ROW.match(text)
        if match:
            counts[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return counts


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def figures(row):
    cells = []
    for kind in COUNTED:
        hit, total = row[kind + "_hit"], row[kind]
        cells.append(f"{hit:>4}/{total:<4} {percent(hit, total)}")
    return " ".join(cells)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--status", required=True, help="folder of run verdicts")
    parser.add_argument("--dat", required=True, help="folder of per-run coverage files")
    parser.add_argument("--out", required=True, help="folder for merged files and annotation")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--known", default="", help="known-issues list")
    parser.add_argument("--files", required=True, help="RTL file list")
    parser.add_argument("--min", type=float, required=True, help="target in percent")
    parser.add_argument("--step", default="coverage", help="name on the summary line")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    results = []

    def check(name, ok, detail):
        results.append((name, ok, detail))

    # Runs
    dat_files = []
    for run in args.runs:
        verdict_path = Path(args.status) / run
        verdict = verdict_path.read_text().strip() if verdict_path.exists() else "FAIL did not run"
        dat = Path(args.dat) / f"{run}.dat"
        if verdict == "PASS" and not dat.exists():
            verdict = "FAIL wrote no coverage file"
        check(run, verdict == "PASS", verdict.removeprefix("FAIL ").removeprefix("PASS"))
        if verdict == "PASS":
            dat_files.append(str(dat))

    # Merge, then fold onto source lines
    out = Path(args.out)
    merged = out / "merged.dat"
    folded_dat = out / "folded.dat"
    try:
        if not dat_files:
            raise ValueError("no passing run wrote coverage")
        for dat in dat_files:
            read_points(dat)
        subprocess.run(["verilator_coverage", "--write", str(merged)] + dat_files,
                       check=True, capture_output=True, text=True)
        points = fold(read_points(merged))
        write_points(folded_dat, points)
    except (ValueError, OSError, subprocess.CalledProcessError) as error:
        detail = getattr(error, "stderr", "") or str(error)
        check("coverage-merge", False, detail.strip().splitlines()[-1])
        return report(results, args.known, args.step)

    # RTL sources and waivers
    listed = Path(args.files)
    rtl_files = [os.path.normpath(listed.parent / name) for name in listed.read_text().split()
                 if name.endswith(".sv")]
    sources = {name: Path(name).read_text().splitlines() for name in rtl_files}
    try:
        waivers = read_waivers(args.waivers)
    except (ValueError, OSError, re.error) as error:
        check("coverage-waivers", False, str(error))
        return report(results, args.known, args.step)
    waived_at = {}
    for waiver in waivers:
        for name in rtl_files:
            if fnmatch.fnmatch(name, waiver["glob"]):
                for number in waived_lines(waiver, sources[name]):
                    waived_at.setdefault((name, number), []).append(waiver)

    # Tally per file
    table = {name: defaultdict(int) for name in rtl_files}
    missed = []
    located = sorted(((dict(key), count) for key, count in points.items()),
                     key=lambda item: (item[0]["f"], int(item[0]["l"])))
    for fields, count in located:
        name, line, kind = fields["f"], int(fields["l"]), fields["t"]
        if kind in COVERS:
            label = fields.get("o") or fields.get("bin") or "cover"
            check(f"coverage-cover-{Path(name).stem}.{label}", count > 0,
                  f"{name}:{line} never hit")
            continue
        if kind not in COUNTED or name not in table:
            continue
        table[name]["points"] += 1
        matching = [waiver for waiver in waived_at.get((name, line), []) if kind in waiver["kinds"]]
        if matching:
            for waiver in matching:
                waiver["points"] += 1
            table[name]["waived"] += 1
            continue
        table[name][kind] += 1
        table[name][kind + "_hit"] += count > 0
        if count == 0:
            text = sources[name][line - 1].strip() if line <= len(sources[name]) else ""
            missed.append(f"{name}:{line} {kind} {fields.get('o', '')}: {text}")

    # Cross-check the folded totals with the coverage tool's own summary
    try:
        summary = subprocess.run(["verilator_coverage", "--report", "summary", str(folded_dat)],
                                 check=True, capture_output=True, text=True).stdout
        tool = summary_counts(summary)
    except (OSError, subprocess.CalledProcessError) as error:
        tool = {}
        check("coverage-summary", False, f"summary report failed: {error}")
    mine = defaultdict(lambda: [0, 0])
    for fields, count in located:
        mine[fields["t"]][0] += count > 0
        mine[fields["t"]][1] += 1
    for kind in ("line", "branch", "user"):
        check(f"coverage-summary-{kind}", tuple(mine[kind]) == tool.get(kind),
              f"{kind} points {mine[kind][0]}/{mine[kind][1]}, the tool counts {tool.get(kind)}")

    # Annotated sources, a point counts as missed only at zero
    annotate = subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                               "--annotate-min", "1", str(folded_dat)],
                              capture_output=True, text=True)
    if annotate.returncode != 0:
        check("coverage-annotate", False, annotate.stderr.strip() or "verilator_coverage failed")

    # Files, totals and waivers
    rows = [f"{'file':<28} {'line points':<16} {'branch points':<16} waived"]
    totals = defaultdict(int)
    for name in rtl_files:
        row = table[name]
        for field in ("line", "line_hit", "branch", "branch_hit", "waived"):
            totals[field] += row[field]
        if row["points"] == 0:
            # A package of constants or a wrapper of instances holds no
            # statement that can be counted, but a file with logic must show
            # points or it was not simulated.
            has_logic = any(LOGIC.search(text) for text in sources[name])
            rows.append(f"{name:<28} no points{'' if has_logic else ' (no logic)'}")
            if has_logic:
                check(f"coverage-file-{Path(name).stem}", False, f"{name} has no coverage point")
            continue
        rows.append(f"{name:<28} {figures(row)} {row['waived']:>6}")
    rows.append(f"{'total':<28} {figures(totals)} {totals['waived']:>6}")
    for kind in COUNTED:
        hit, total = totals[kind + "_hit"], totals[kind]
        check(f"coverage-{kind}", total > 0 and 100.0 * hit >= args.min * total,
              f"{kind} points {percent(hit, total).strip()} ({hit}/{total}), target {args.min:g}%")
    for waiver in waivers:
        check(f"coverage-waiver-{waiver['where']}", waiver["points"] > 0, "removes no point")

    # Every cover macro of the RTL reached the data
    declared = sum(len(re.findall(r"`KT_COVER(_CLK)?\(", text))
                   for name in rtl_files for text in sources[name])
    counted = sum(1 for fields, _ in located if fields["t"] == "user" and fields["f"] in table)
    check("coverage-cover-count", declared == counted,
          f"{declared} cover macros in the RTL, {counted} cover points in the data")

    print("\n".join(rows))
    print("\nWaivers:")
    for waiver in waivers:
        print(f"  {waiver['where']}: {waiver['points']} points, {waiver['reason']}")
    print(f"\nMissed line and branch points ({len(missed)}), annotated in {out / 'annotated'}:")
    for text in missed:
        print(f"  {text}")
    print()
    return report(results, args.known, args.step)


def report(results, known_path, step):
    known = {}
    if known_path and os.path.exists(known_path):
        with open(known_path, encoding="utf-8") as handle:
            for text in handle:
                fields = text.split(None, 1)
                if len(fields) == 2 and not fields[0].startswith("#"):
                    known[fields[0]] = fields[1].strip()
    passed = failed = listed = 0
    for name, ok, detail in results:
        if ok:
            passed += 1
            if name in known:
                print(f"note  {name} passes but is listed as a known issue")
        elif name in known:
            listed += 1
            print(f"known {name}: {detail} ({known[name]})")
        else:
            failed += 1
            print(f"FAIL  {name}: {detail}")
    if listed:
        print(f"{listed} known issues failed as listed in {known_path}")
    print(f"{step}: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
