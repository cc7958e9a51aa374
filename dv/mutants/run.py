#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the tree and judge it.

A row listed in equivalent.tsv is proved equal to the design with eqy
(equiv.py) instead of being simulated. Every other row runs its test at one
simulator thread, ending at the first error, and is killed when the test fails
at run time (a failed check, assertion or the bench's cycle watchdog). A build
error or a wall-clock time-out is not a kill. A survivor listed in waived.tsv
is reported as waived, and at most two rows may be waived. A row named
mutant_ID in dv/known_failing.txt is known to be open (its proof gives no
answer in the time a run allows); it is not run, and is reported as known
open with the reason given there.

Rows run side by side as far as the job pool (dv/pool.py) allows: the cores of
make's job slots, or this process's cores outside make, and the memory free at the
start of the run, the longest kinds first. The result table, with the
seconds of each row, goes to BUILD/mutants/results.tsv. The exit status is
non-zero on a survivor, a proof that fails or gives no answer, a row that
could not be judged, or more than two waivers.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import pool  # noqa: E402
TABLE = HERE / "mutants.tsv"
WAIVED = HERE / "waived.tsv"
EQUIVALENT = HERE / "equivalent.tsv"
KNOWN_FAILING = ROOT / "dv" / "known_failing.txt"
MAX_WAIVED = 2
COPY_ITEMS = ["Makefile", "rtl", "dv", "tools", "syn"]
# an error message of the simulator is followed by the time it was raised
RUNTIME_ERROR = re.compile(r"^(ERROR|FATAL): .*\n\s+Time: ", re.MULTILINE)
VERDICT = re.compile(r"^(PASS|FAIL)\b", re.MULTILINE)
GOOD = ("killed", "proved equivalent", "waived")
OPEN = "known open"

# Memory of one job in GB and the cores it keeps busy. A top-level run with the
# simulator's code built on its one thread peaked at 0.9 GB (1.6 to 3.0 GB with its
# build thread), and a unit bench below 1 GB. A proof lets eqy run two strategies at a
# time, but its processor time came to 0.8 to 1.4 times its wall time (six rows, two
# at a time on four cores), so it holds one core and a row can run beside it.
NEEDS = {
    "proof": (4.0, 1),
    "top": (1.5, 1),
    "unit": (1.0, 1),
}
ORDER = ("proof", "top", "unit")


def read_rows():
    lines = [l for l in TABLE.read_text().splitlines() if not l.startswith("#")]
    columns = lines[0].split("\t")
    return [dict(zip(columns, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_reasons(path):
    if not path.exists():
        return {}
    out = {}
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            ident, reason = line.split("\t", 1)
            out[ident] = reason
    return out


def read_open():
    out = {}
    if KNOWN_FAILING.exists():
        for line in KNOWN_FAILING.read_text().splitlines():
            if line.startswith("mutant_"):
                name, reason = (line.split(None, 1) + [""])[:2]
                out[name.removeprefix("mutant_")] = reason.strip()
    return out


def apply_row(row, tree):
    """Write the row's fault into its file under tree; the line number, or None."""
    target = tree / row["file"]
    if not target.exists():
        return None
    text = target.read_text().splitlines(keepends=True)
    # edits above a row move its line; the nearest line with the same text stands for it
    places = [i + 1 for i, line in enumerate(text) if line.strip() == row["old"]]
    if not places:
        return None
    number = min(places, key=lambda place: abs(place - int(row["line"])))
    text[number - 1] = text[number - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(text))
    return number


def read_costs():
    """Processor seconds of each test's last run, from dv/test_cost.txt."""
    path = ROOT / "dv" / "test_cost.txt"
    costs = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) >= 2 and not line.startswith("#"):
                costs[words[0]] = float(words[1])
    return costs


def kind_of(row, test, equivalent, known_open):
    if row["id"] in known_open:
        return None
    if row["id"] in equivalent:
        return "proof"
    return "top" if test.startswith("top_") else "unit"


def run_test(row, test, work, timeout):
    copy = work / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, copy / item)
    line = apply_row(row, copy)
    if line is None:
        return "line gone", "old text not found in its file"
    moved = f" (applied at line {line})" if line != int(row["line"]) else ""

    try:
        subprocess.run(
            ["make", "--no-print-directory", "run-one", f"T={test}", "BUILD=build",
             "SIM_THREADS=1", "SIM_FIRST_ERROR=1", f"TEST_TIMEOUT={timeout}"],
            cwd=copy, capture_output=True, text=True, timeout=timeout + 60,
            env=pool.Share.child_env(),
        )
    except subprocess.TimeoutExpired:
        return "timed out", "wall-clock limit, not a kill"
    log = copy / "build" / "test" / f"{test}.log"
    rc_file = copy / "build" / "test" / f"{test}.rc"
    if not log.exists() or not rc_file.exists():
        return "no result", "test produced no log"
    rc = rc_file.read_text().strip()
    body = log.read_text(errors="replace")
    verdicts = VERDICT.findall(body)
    if rc == "124":
        return "timed out", "wall-clock limit, not a kill"
    if rc == "0" and verdicts and verdicts[-1] == "PASS":
        return "survived", moved.strip()
    first = RUNTIME_ERROR.search(body)
    if first:
        return "killed", body[first.start():].splitlines()[0][:120] + moved
    if verdicts and verdicts[-1] == "FAIL":
        return "killed", "final verdict FAIL" + moved
    shutil.copy2(log, work / f"{row['id']}.log")
    return "no build", "failed before the simulation ran" + moved


def run_proof(row, build, timeout):
    result = subprocess.run(
        [sys.executable, str(HERE / "equiv.py"), "--build", build, "--timeout", str(timeout),
         row["id"]],
        cwd=ROOT, capture_output=True, text=True, env=pool.Share.child_env(),
    )
    lines = result.stdout.strip().splitlines()
    verdict = lines[-1] if lines else "no output"
    if result.returncode == 0 and verdict.startswith(f"{row['id']}: proved"):
        return "proved equivalent", "eqy"
    if "different" in verdict:
        return "not equivalent", verdict
    return "proof undecided", verdict or result.stderr.strip()[-200:]


def judge(row, kind, work, args, waived, equivalent, known_open):
    if kind is None:
        return OPEN, known_open[row["id"]]
    if kind == "proof":
        return run_proof(row, args.build, args.timeout)
    result, note = run_test(row, args.test or row["test"], work, args.timeout)
    if result == "survived" and row["id"] in waived and not args.test:
        return "waived", waived[row["id"]]
    return result, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--timeout", type=int, default=2400,
                        help="wall-clock limit of one row in seconds")
    parser.add_argument("--test", help="run the rows against this test instead of their own")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = read_rows()
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    waived = read_reasons(WAIVED)
    equivalent = {} if args.test else read_reasons(EQUIVALENT)
    known_open = {} if args.test else read_open()
    work = (ROOT / args.build / "mutants").resolve()
    work.mkdir(parents=True, exist_ok=True)

    share = pool.Share()
    print(f"mutants: {len(rows)} rows, {share.cores} cores, {share.budget / 1e6:.1f} GB for the jobs",
          flush=True)

    kinds = {r["id"]: kind_of(r, args.test or r["test"], equivalent, known_open) for r in rows}
    cost = read_costs()
    queue = sorted(rows, key=lambda r: (ORDER.index(kinds[r["id"]] or "proof"),
                                        -cost.get(args.test or r["test"], 0)))
    results = {}
    seconds = {}
    threads = []
    start = time.monotonic()

    def worker(row, handle):
        began = time.monotonic()
        try:
            results[row["id"]] = judge(row, kinds[row["id"]], work, args, waived, equivalent,
                                       known_open)
        except Exception as error:  # a crash of the runner is reported against the row
            results[row["id"]] = ("no result", f"runner error: {error}")
        finally:
            seconds[row["id"]] = time.monotonic() - began
            if handle:
                share.give(handle)
            with share.lock:
                print(f"done {row['id']:4} {results[row['id']][0]} after {seconds[row['id']]:.0f} s",
                      flush=True)

    # in order, each row waiting for its share, so a large job is never passed by small ones
    for row in queue:
        kind = kinds[row["id"]]
        handle = None
        if kind:
            memory, cores = NEEDS[kind]
            handle = share.take(cores, int(memory * 1e6), f"mutant-{row['id']}")
        thread = threading.Thread(target=worker, args=(row, handle))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()
    elapsed = time.monotonic() - start

    lines = ["id\tunit\ttest\tresult\tseconds\tnote"]
    for row in rows:
        result, note = results[row["id"]]
        test = args.test or row["test"]
        took = seconds[row["id"]]
        lines.append("\t".join([row["id"], row["unit"], test, result, f"{took:.0f}", note]))
        print(f"{row['id']:4} {row['unit']:9} {test:22} {result:17} {took:6.0f} s  {note}")
    (work / "results.tsv").write_text("\n".join(lines) + "\n")

    outcome = [results[r["id"]][0] for r in rows]
    counts = {kind: outcome.count(kind) for kind in GOOD}
    still_open = outcome.count(OPEN)
    failed = sum(1 for r in outcome if r not in GOOD and r != OPEN)
    print(f"{len(rows)} rows in {elapsed / 60:.1f} minutes")
    print(f"  killed             {counts['killed']}")
    print(f"  proved equivalent  {counts['proved equivalent']}")
    print(f"  waived             {counts['waived']}")
    print(f"  known open         {still_open}")
    print(f"  failed             {failed}")
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows waived in {WAIVED.name}, at most {MAX_WAIVED} allowed")
        failed += 1
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
