#!/usr/bin/env python3
"""Run the SymbiYosys jobs and print one line per property."""

import argparse
import concurrent.futures
import csv
import io
import pathlib
import re
import subprocess
import sys
import time


def tasks_of(job):
    text = job.read_text()
    match = re.search(r"^\[tasks\]\n(.*?)(?:^\[|\Z)", text, re.M | re.S)
    if not match:
        return [None]
    return [line.split()[0] for line in match.group(1).splitlines()
            if line.strip() and not line.startswith("#")]


def options_of(config):
    mode = re.search(r"^mode\s+(\w+)", config, re.M)
    depth = re.search(r"^depth\s+(\d+)", config, re.M)
    engine = re.search(r"^\[engines\]\n\s*(\S+(?:\s+\S+)?)", config, re.M)
    return (mode.group(1) if mode else "?", int(depth.group(1)) if depth else 20,
            engine.group(1) if engine else "?")


def run_job(job, out_dir, limit):
    start = time.monotonic()
    prefix = out_dir / job.stem
    cmd = ["sby", "-f", "--prefix", str(prefix), str(job)]
    if tasks_of(job) == [None]:
        cmd = ["sby", "-f", "-d", str(prefix), str(job)]
    try:
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=limit)
        timed_out = False
        log = proc.stdout
    except subprocess.TimeoutExpired as err:
        timed_out = True
        log = err.stdout.decode() if isinstance(err.stdout, bytes) else (err.stdout or "")
    (out_dir / f"{job.stem}.log").write_text(log)
    return job, timed_out, time.monotonic() - start


def report(job, out_dir, timed_out, seconds):
    lines = []
    ok = True
    for task in tasks_of(job):
        name = job.stem if task is None else f"{job.stem}_{task}"
        work = out_dir / name
        label = f"{job.stem}" + ("" if task is None else f" ({task})")
        if timed_out:
            lines.append(f"FAIL  {label}: over the time limit after {seconds:.0f} s")
            ok = False
            continue
        status_file = work / "status"
        config_file = work / "config.sby"
        if not status_file.exists() or not config_file.exists():
            lines.append(f"FAIL  {label}: no status (see {out_dir}/{job.stem}.log)")
            ok = False
            continue
        status = status_file.read_text().split()[0]
        mode, depth, engine = options_of(config_file.read_text())
        query = subprocess.run(["sby", "--statusfmt", "csv", "--status", str(work)],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        table = query.stdout[query.stdout.find("time,task_name"):]
        latest = {}
        for row in csv.DictReader(io.StringIO(table)):
            if task is not None and row.get("task_name") != task:
                continue
            if row.get("kind") != "ASSERT" or "_witness_" in row.get("name", ""):
                continue
            latest[row["name"]] = row
        if not latest:
            lines.append(f"FAIL  {label}: no property status in {work}")
            ok = False
            continue
        for prop, row in sorted(latest.items()):
            short = prop.split(".")[-1]
            if status == "PASS" and row["status"] == "PASS":
                if mode == "prove":
                    how = "proved by induction" + (" (PDR)" if engine.startswith("abc pdr") else "")
                else:
                    how = f"bounded, depth {depth}"
                lines.append(f"pass  {label}: {short}: {how}")
            else:
                lines.append(f"FAIL  {label}: {short}: {row['status'] or 'no answer'}"
                             f" (job {status})")
                ok = False
        if status != "PASS":
            ok = False
        lines.append(f"      {label}: {mode}, {engine}, {seconds:.0f} s for the job")
    return ok, lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=300, help="seconds per job")
    parser.add_argument("sby", nargs="+")
    args = parser.parse_args()
    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    jobs = [pathlib.Path(j) for j in args.sby]

    start = time.monotonic()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for job, timed_out, seconds in pool.map(lambda j: run_job(j, out_dir, args.limit), jobs):
            results[job] = (timed_out, seconds)

    failed = 0
    for job in jobs:
        ok, lines = report(job, out_dir, *results[job])
        print("\n".join(lines))
        failed += not ok
    print(f"formal: {len(jobs) - failed} of {len(jobs)} jobs proved, "
          f"{time.monotonic() - start:.0f} s in all")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
