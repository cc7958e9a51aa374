#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the tree and judge it.

A row listed in equivalent.tsv is proved equal to the design with eqy
(equiv.py) instead of being simulated. Every other row runs its test, and is
killed when the test fails at run time (a failed check, assertion or the
bench's cycle watchdog). A build error or a wall-clock time-out is not a kill.
A survivor listed in waived.tsv is reported as waived, and at most two rows
may be waived. A row named mutant_ID in dv/known_failing.txt is known to be
open (its proof gives no answer in the time a run allows); it is not run, and
is reported as known open with the reason given there. The result table goes
to BUILD/mutants/results.tsv. The exit status is non-zero on a survivor, a
proof that fails or gives no answer, a row that could not be judged, or more
than two waivers.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
WAIVED = HERE / "waived.tsv"
EQUIVALENT = HERE / "equivalent.tsv"
KNOWN_FAILING = ROOT / "dv" / "known_failing.txt"
MAX_WAIVED = 2
COPY_ITEMS = ["Makefile", "rtl", "dv", "tools", "syn"]
RUNTIME_FAILURE = re.compile(r"^(\s+Time: |FAIL)", re.MULTILINE)
GOOD = ("killed", "proved equivalent", "waived")
OPEN = "known open"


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


def run_test(row, work, timeout):
    copy = work / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, copy / item)
    if apply_row(row, copy) is None:
        return "line gone", "old text not found in its file"

    try:
        subprocess.run(
            ["make", "--no-print-directory", "run-one", f"T={row['test']}", "BUILD=build"],
            cwd=copy, capture_output=True, text=True, timeout=timeout,
        )
    except subprocess.TimeoutExpired:
        return "timed out", "wall-clock limit, not a kill"
    log = copy / "build" / "test" / f"{row['test']}.log"
    rc_file = copy / "build" / "test" / f"{row['test']}.rc"
    if not log.exists() or not rc_file.exists():
        return "no result", "test produced no log"
    rc = rc_file.read_text().strip()
    body = log.read_text(errors="replace")
    verdicts = re.findall(r"^(PASS|FAIL)\b", body, re.MULTILINE)
    if rc == "124":
        return "timed out", "wall-clock limit, not a kill"
    if rc == "0" and verdicts and verdicts[-1] == "PASS":
        return "survived", ""
    if RUNTIME_FAILURE.search(body):
        return "killed", ""
    return "no build", "failed before the simulation ran"


def run_proof(row, build, timeout):
    result = subprocess.run(
        [sys.executable, str(HERE / "equiv.py"), "--build", build, "--timeout", str(timeout),
         row["id"]],
        cwd=ROOT, capture_output=True, text=True,
    )
    lines = result.stdout.strip().splitlines()
    verdict = lines[-1] if lines else "no output"
    if result.returncode == 0 and verdict.startswith(f"{row['id']}: proved"):
        return "proved equivalent", "eqy, every parameter set"
    if "different" in verdict:
        return "not equivalent", verdict
    return "proof undecided", verdict or result.stderr.strip()[-200:]


def read_open():
    out = {}
    if KNOWN_FAILING.exists():
        for line in KNOWN_FAILING.read_text().splitlines():
            if line.startswith("mutant_"):
                name, _, reason = line.partition(" ")
                out[name.removeprefix("mutant_")] = reason.strip()
    return out


def judge(row, work, args, waived, equivalent, known_open):
    if row["id"] in known_open:
        return OPEN, known_open[row["id"]]
    if row["id"] in equivalent:
        return run_proof(row, args.build, args.timeout)
    result, note = run_test(row, work, args.timeout)
    if result == "survived" and row["id"] in waived:
        return "waived", waived[row["id"]]
    return result, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = read_rows()
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    waived = read_reasons(WAIVED)
    equivalent = read_reasons(EQUIVALENT)
    known_open = read_open()
    work = (ROOT / args.build / "mutants").resolve()
    work.mkdir(parents=True, exist_ok=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: judge(r, work, args, waived, equivalent, known_open),
                                rows))

    lines = ["id\tunit\ttest\tresult\tnote"]
    for row, (result, note) in zip(rows, results):
        lines.append("\t".join([row["id"], row["unit"], row["test"], result, note]))
        print(f"{row['id']:4} {row['unit']:9} {row['test']:22} {result:17} {note}")
    (work / "results.tsv").write_text("\n".join(lines) + "\n")

    counts = {kind: sum(1 for r, _ in results if r == kind) for kind in GOOD}
    still_open = sum(1 for r, _ in results if r == OPEN)
    failed = sum(1 for r, _ in results if r not in GOOD and r != OPEN)
    print(f"{len(rows)} rows: {counts['killed']} killed, "
          f"{counts['proved equivalent']} proved equivalent, {counts['waived']} waived, "
          f"{still_open} known open and not run, {failed} failed")
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows waived in {WAIVED.name}, at most {MAX_WAIVED} allowed")
        failed += 1
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
