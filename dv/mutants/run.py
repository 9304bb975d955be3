#!/usr/bin/env python3
# ============================================================================
# run.py : runs each mutant on a copy of the tree
# ============================================================================
import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
MAX_WAIVERS = 2
SUMMARY = re.compile(r"^[A-Za-z0-9_.]+: ([0-9]+) passed, ([0-9]+) failed")
PASSED = {"killed", "waived"}


# ============================================================================
# Table and tests
# ============================================================================
def read_table(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


# Top-level testbenches by test prefix
TESTBENCHES = {"": ("dv/tb/tb.f", "tb_top"), "pts": ("dv/pts/tb/tb.f", "tb_pts_top"),
               "tod": ("dv/tod/tb/tb.f", "tb_tod_top")}


def test_command(template, test, seed, out_dir):
    if test.startswith("dv/unit/"):
        name = Path(test).name
        fields = {"@LIST@": f"{test}/tb.f", "@TOP@": f"tb_{name}", "@SEED@": seed,
                  "@ARGS@": f"+SEED={seed}"}
    else:
        prefix, _, test = test.rpartition(":")
        name, _, test_seed = test.rpartition("-")
        if prefix not in TESTBENCHES or not name or not test_seed.isdigit():
            return None
        tb_list, tb_top = TESTBENCHES[prefix]
        fields = {"@LIST@": tb_list, "@TOP@": tb_top, "@SEED@": test_seed,
                  "@ARGS@": f"+TEST={name} +SEED={test_seed} +OUT_DIR={out_dir}"}
    for key, value in fields.items():
        template = template.replace(key, value)
    return template


# ============================================================================
# Copies
# ============================================================================
def copy_tree(target, out):
    if target.exists():
        shutil.rmtree(target)
    skipped = {ROOT / ".git", ROOT / "build", out}

    # Build folders of other runs at the top of the tree are never copied
    def ignore(folder, names):
        top = Path(folder) == ROOT
        return [name for name in names
                if Path(folder, name) in skipped or name == "__pycache__"
                or (top and name.startswith("build"))]

    # Temporary files of other jobs in the tree may vanish during the copy
    try:
        shutil.copytree(ROOT, target, ignore=ignore, symlinks=True)
    except shutil.Error as error:
        kept = [entry for entry in error.args[0] if Path(entry[0]).exists()]
        if kept:
            raise shutil.Error(kept) from error


def find_line(path, old):
    if not path.is_file():
        return None, f"{path.name} is gone"
    lines = path.read_text().splitlines(keepends=True)
    hits = [index for index, line in enumerate(lines) if line.strip() == old]
    if len(hits) != 1:
        return None, f"the old text is on {len(hits)} lines of {path.name}"
    return (lines, hits[0]), None


def apply(tree, row):
    found, problem = find_line(tree / row["file"], row["old"])
    if problem:
        return problem
    lines, index = found
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    (tree / row["file"]).write_text("".join(lines))
    return None


# ============================================================================
# Runs
# ============================================================================
def execute(command, cwd, log, timeout):
    with open(log, "w") as handle:
        process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def summary(log):
    counts = None
    for line in Path(log).read_text(errors="replace").splitlines():
        match = SUMMARY.match(line)
        if match:
            counts = (int(match.group(1)), int(match.group(2)))
    return counts


# The run is elaborated on its own first, so that a design that does not build
# is never taken for a test that failed.
def run_test(tree, test, args, out):
    out.mkdir(parents=True, exist_ok=True)
    (out / "sim_out").mkdir(exist_ok=True)
    elab = test_command(args.elab, test, args.seed, str(out / "sim_out"))
    sim = test_command(args.sim, test, args.seed, str(out / "sim_out"))
    if sim is None:
        return "error", f"no testbench for test {test}"

    code = execute(elab, tree, out / "elab.log", args.timeout)
    if code is None:
        return "timeout", f"elaboration ran past {args.timeout} s"
    if code != 0:
        return "build error", f"elaboration exit code {code}, see {out / 'elab.log'}"

    code = execute(sim, tree, out / "sim.log", args.timeout)
    counts = summary(out / "sim.log")
    if code is None:
        return "timeout", f"wall clock past {args.timeout} s"
    if code < 0 or code >= 128:
        return "error", f"simulator ended by a signal, see {out / 'sim.log'}"
    if code != 0:
        found = f"{counts[1]} checks failed" if counts else "stopped before its summary line"
        return "failed", f"exit code {code}, {found}"
    if counts is None:
        return "error", f"no summary line in {out / 'sim.log'}"
    if counts[1] != 0:
        return "failed", f"{counts[1]} checks failed"
    if counts[0] == 0:
        return "error", "no check was made"
    return "passed", f"{counts[0]} checks passed"


def run_mutant(row, args, baseline):
    start = time.monotonic()
    out = args.out / row["id"]
    tree = out / "tree"
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)

    if baseline[row["test"]][0] != "passed":
        verdict, detail = "not run", f"{row['test']} fails without the mutant"
    else:
        copy_tree(tree, args.out)
        problem = apply(tree, row)
        if problem:
            verdict, detail = "line gone", f"{problem}, the row leaves the table"
        else:
            verdict, detail = run_test(tree, row["test"], args, out)
            verdict = {"failed": "killed", "passed": "survived"}.get(verdict, verdict)
            if verdict == "survived" and row["waiver"].strip():
                verdict, detail = "waived", row["waiver"].strip()
            if verdict == "build error":
                detail = f"{detail}, the row leaves the table"
        if not args.keep:
            shutil.rmtree(tree, ignore_errors=True)
    return row, verdict, detail, time.monotonic() - start


def run_baseline(tests, args):
    tree = args.out / "baseline" / "tree"
    copy_tree(tree, args.out)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {test: pool.submit(run_test, tree, test, args,
                                     args.out / "baseline" / test.replace("/", "_"))
                   for test in tests}
        results = {test: future.result() for test, future in futures.items()}
    if not args.keep:
        shutil.rmtree(tree, ignore_errors=True)
    return results


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the table on copies.")
    parser.add_argument("ids", nargs="*", help="rows to run, every row if none")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants",
                        help="folder for the copies and logs")
    parser.add_argument("--jobs", "-j", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of a run in s")
    parser.add_argument("--seed", default="1", help="seed of the unit testbenches")
    parser.add_argument("--check", action="store_true",
                        help="check the rows and the unmutated tests, and run no mutant")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    args = parser.parse_args()
    args.out = args.out.resolve()

    # Simulator commands expanded by make, with @LIST@, @TOP@, @SEED@ and
    # @ARGS@ filled in here for each run
    args.elab = os.environ.get("MUTANT_ELAB", "")
    args.sim = os.environ.get("MUTANT_SIM", "")
    if not args.elab or not args.sim:
        sys.exit("mutants: MUTANT_ELAB and MUTANT_SIM are not set, run make mutants")
    if not args.table.is_file():
        sys.exit(f"mutants: {args.table} is missing")
    rows = read_table(args.table)
    if not rows:
        sys.exit(f"mutants: {args.table} holds no row")
    unknown = set(args.ids) - {row["id"] for row in rows}
    if unknown:
        sys.exit(f"mutants: no row {' '.join(sorted(unknown))}")
    selected = [row for row in rows if not args.ids or row["id"] in args.ids]
    args.out.mkdir(parents=True, exist_ok=True)
    passed = failed = 0

    # Waiver limit
    waivers = [row["id"] for row in rows if row["waiver"].strip()]
    if len(waivers) > MAX_WAIVERS:
        print(f"FAIL  waivers: {' '.join(waivers)} are waived, at most {MAX_WAIVERS} may be")
        failed += 1

    # Rows on the working tree
    if args.check:
        for row in selected:
            found, problem = find_line(ROOT / row["file"], row["old"])
            if problem:
                failed += 1
                print(f"FAIL  {row['id']}: {problem}")
                continue
            passed += 1
            number = found[1] + 1
            moved = "" if str(number) == row["line"] else f", moved from line {row['line']}"
            print(f"pass  {row['id']}: old text on {row['file']}:{number}{moved}")

    # Named tests without a mutant
    tests = sorted({row["test"] for row in selected})
    baseline = run_baseline(tests, args)
    for test in tests:
        verdict, detail = baseline[test]
        if args.check:
            passed += verdict == "passed"
            failed += verdict != "passed"
        print(f"{'pass' if verdict == 'passed' else 'FAIL'}  unmutated {test}: {verdict}, {detail}")

    # Mutants
    if not args.check:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_mutant, row, args, baseline) for row in selected]
            for future in futures:
                row, verdict, detail, seconds = future.result()
                passed += verdict in PASSED
                failed += verdict not in PASSED
                print(f"{'pass' if verdict in PASSED else 'FAIL'}  {row['id']} {verdict:11} "
                      f"{row['unit']:13} {row['class']:7} {row['test']}: {detail} "
                      f"({seconds:.1f} s)")

    print(f"mutants: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
