#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the tree and run its test.

A mutant is killed when its test fails at run time (a failed check, assertion
or the bench's cycle watchdog). A build error or a wall-clock time-out is not a
kill. The result table goes to BUILD/mutants/results.tsv; the exit status is
non-zero when a mutant survives that is not waived, or when any row could not
be judged.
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
COPY_ITEMS = ["Makefile", "rtl", "dv", "tools", "syn"]
RUNTIME_FAILURE = re.compile(r"^(\s+Time: |FAIL)", re.MULTILINE)


def read_rows():
    lines = [l for l in TABLE.read_text().splitlines() if not l.startswith("#")]
    columns = lines[0].split("\t")
    return [dict(zip(columns, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_waived():
    if not WAIVED.exists():
        return {}
    out = {}
    for line in WAIVED.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            ident, reason = line.split("\t", 1)
            out[ident] = reason
    return out


def run_one(row, work, timeout):
    copy = work / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, copy / item)

    target = copy / row["file"]
    if not target.exists():
        return "line gone", "file missing"
    text = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    # edits above a row move its line; the nearest line with the same text stands for it
    places = [i + 1 for i, line in enumerate(text) if line.strip() == row["old"]]
    if not places:
        return "line gone", "old text not found in its file"
    number = min(places, key=lambda place: abs(place - number))
    text[number - 1] = text[number - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(text))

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
    waived = read_waived()
    work = (ROOT / args.build / "mutants").resolve()
    work.mkdir(parents=True, exist_ok=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: run_one(r, work, args.timeout), rows))

    bad = 0
    lines = ["id\tunit\ttest\tresult\tnote"]
    for row, (result, note) in zip(rows, results):
        if result == "survived" and row["id"] in waived:
            result, note = "waived", waived[row["id"]]
        elif result != "killed":
            bad += 1
        lines.append("\t".join([row["id"], row["unit"], row["test"], result, note]))
        print(f"{row['id']:4} {row['unit']:9} {row['test']:16} {result:9} {note}")
    (work / "results.tsv").write_text("\n".join(lines) + "\n")
    killed = sum(1 for r, _ in results if r == "killed")
    print(f"{killed} killed, {len(rows) - killed} not killed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
