#!/usr/bin/env python3
"""Run the SymbiYosys jobs of formal/ and print one line per property and per job."""

import argparse
import csv
import io
import os
import pathlib
import re
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dv"))
import pool  # noqa: E402

# time sby needs past a job's own timeout to stop its engines and write its status
GRACE_S = 60


def tasks_of(text):
    match = re.search(r"^\[tasks\]\n(.*?)(?:^\[|\Z)", text, re.M | re.S)
    if not match:
        return [None]
    return [line.split()[0] for line in match.group(1).splitlines()
            if line.strip() and not line.startswith("#")]


def option(text, name):
    match = re.search(rf"^(?:\w+:\s*)?{name}\s+(\S+)", text, re.M)
    return match.group(1) if match else None


def engine_of(text):
    match = re.search(r"^\[engines\]\n\s*(\S+(?:\s+\S+)?)", text, re.M)
    return match.group(1) if match else "?"


class Job:
    def __init__(self, path, memory_mb):
        self.path = path
        self.name = path.stem
        self.text = path.read_text()
        self.tasks = tasks_of(self.text)
        limit = option(self.text, "timeout")
        self.limit = int(limit) if limit else None
        self.engine = engine_of(self.text)
        memory = re.search(r"^#\s*memory_mb\s+(\d+)", self.text, re.M)
        self.memory_kb = 1024 * (int(memory.group(1)) if memory else memory_mb)
        # a proof by induction with smtbmc runs its base case and its step at once
        self.cores = 2 if option(self.text, "mode") == "prove" and self.engine.startswith("smtbmc") else 1
        self.timed_out = False
        self.seconds = 0.0
        self.error = None


def run_job(job, out_dir):
    prefix = out_dir / job.name
    if job.tasks == [None]:
        cmd = ["sby", "-f", "-d", str(prefix), str(job.path)]
    else:
        cmd = ["sby", "-f", "--prefix", str(prefix), str(job.path)]
    # abc has been seen to hang under a long TMPDIR, so the jobs get a short one
    env = dict(pool.Share.child_env(), TMPDIR="/tmp")
    start = time.monotonic()
    with open(out_dir / f"{job.name}.log", "w") as log:
        proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, text=True,
                                env=env, start_new_session=True)
        try:
            proc.wait(timeout=job.limit * len(job.tasks) + GRACE_S)
        except subprocess.TimeoutExpired:
            job.timed_out = True
            os.killpg(proc.pid, 9)
            proc.wait()
    job.seconds = time.monotonic() - start


def schedule(jobs, out_dir, share, order):
    """Start the jobs in the given order, each when its cores and memory are free."""
    pending = sorted(jobs, key=order)

    def work(job, handle):
        try:
            run_job(job, out_dir)
        except Exception as err:  # a job that cannot start fails, it is never skipped
            job.error = str(err)
        finally:
            share.give(handle)

    threads = []
    for job in pending:
        handle = share.take(job.cores, job.memory_kb, f"formal-{job.name}")
        thread = threading.Thread(target=work, args=(job, handle))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()


def property_rows(work, task):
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
    return latest


def report(job, out_dir):
    lines = []
    ok = True
    for task in job.tasks:
        name = job.name if task is None else f"{job.name}_{task}"
        work = out_dir / name
        label = job.name if task is None else f"{job.name} ({task})"
        status_file = work / "status"
        config_file = work / "config.sby"
        if job.error:
            lines.append(f"FAIL  {label}: not started ({job.error})")
            ok = False
            continue
        if job.timed_out:
            lines.append(f"FAIL  {label}: killed {GRACE_S} s past its limit of {job.limit} s a task")
            ok = False
            continue
        if not status_file.exists() or not config_file.exists():
            lines.append(f"FAIL  {label}: no status (see {out_dir}/{job.name}.log)")
            ok = False
            continue
        status = status_file.read_text().split()[0]
        config = config_file.read_text()
        mode = option(config, "mode") or "?"
        depth = option(config, "depth")
        latest = property_rows(work, task)
        if not latest:
            lines.append(f"FAIL  {label}: no property status in {work}")
            ok = False
            continue
        if status == "PASS" and mode == "prove":
            how = "proved by induction" + (f", depth {depth}" if depth else ", PDR")
        elif status == "PASS" and mode == "bmc":
            how = f"bounded, depth {depth or 20}"
        else:
            how = f"{status.lower()}, {mode}" + (f" depth {depth}" if depth else "")
            ok = False
        for prop, row in sorted(latest.items()):
            short = prop.split(".")[-1]
            if status == "PASS" and row["status"] == "PASS":
                lines.append(f"pass  {label}: {short}")
            else:
                lines.append(f"FAIL  {label}: {short}: {row['status'] or 'no answer'}")
                ok = False
        lines.append(f"{'pass' if ok else 'FAIL'}  {label}: {how}, {job.engine}, "
                     f"{job.seconds:.0f} s of {job.limit} s")
    return ok, lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--job-mem-mb", type=int, default=1000,
                        help="memory kept for a job that names none (# memory_mb N)")
    parser.add_argument("--known", help="known-failing list: a name, then the reason")
    parser.add_argument("sby", nargs="+")
    args = parser.parse_args()
    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    jobs = [Job(pathlib.Path(j), args.job_mem_mb) for j in args.sby]

    unlimited = [j.name for j in jobs if j.limit is None]
    if unlimited:
        print(f"formal: no timeout in the options of {', '.join(unlimited)}")
        return 1

    share = pool.Share()
    print(f"formal: {len(jobs)} jobs on {share.cores} cores and {share.budget // 1024} MB free")
    start = time.monotonic()
    schedule(jobs, out_dir, share, order=lambda job: -job.limit)

    known = {}
    if args.known and pathlib.Path(args.known).exists():
        for line in pathlib.Path(args.known).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()

    failed = 0
    expected = 0
    for job in jobs:
        ok, lines = report(job, out_dir)
        print("\n".join(lines))
        name = f"formal_{job.name}"
        if not ok and name in known:
            print(f"      {job.name}: known failing, {known[name]}")
            expected += 1
        elif ok and name in known:
            print(f"      {job.name}: listed as known failing but proved")
        else:
            failed += not ok
    print(f"formal: {len(jobs) - failed - expected} of {len(jobs)} jobs proved, "
          f"{expected} known failing, {time.monotonic() - start:.0f} s in all")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
