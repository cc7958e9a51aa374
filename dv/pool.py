#!/usr/bin/env python3
"""Shared job slots of the test targets, and the time of each target.

Make hands out the cores as jobserver tokens. Memory is held in a ledger: a job
waits until the memory that it is expected to need fits beside what the running
jobs hold and what the jobs waiting ahead of it need, within the memory free when
make started. A command started under a
slot runs its own children without asking again.

  pool.py run TARGET NAME KB [--cores N] -- COMMAND...   one job, its span recorded
  pool.py shell TARGET NAME KB SHELL ARGS...             the same, as make's SHELL
  pool.py done TARGET [STATUS] [--expect N]            the target's time and result
  pool.py order < WORDS                                 names, the highest cost first
"""
import argparse
import fcntl
import os
import re
import resource
import select
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

HELD = "POOL_HELD"


def pool_dir():
    return Path(os.environ.get("POOL_DIR", "build/pool"))


def memory_budget_kb():
    budget = os.environ.get("POOL_MEM_KB")
    if budget:
        return int(budget)
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1])
    raise SystemExit("pool: no MemAvailable in /proc/meminfo")


def alive(pid):
    try:
        os.kill(pid, 0)
    except ProcessLookupError:
        return False
    except PermissionError:
        return True
    return True


class Ledger:
    """Memory held by running jobs, one line 'pid tag kB' each, and the jobs waiting for
    memory, one line 'pid tag kB waiting' each in the order they came, under a file lock.
    A job starts only when it fits beside the running jobs and every job that waits
    ahead of it, so a large job is never passed over for good by smaller ones."""

    def __init__(self, folder):
        folder.mkdir(parents=True, exist_ok=True)
        self.path = folder / "memory"
        self.path.touch(exist_ok=True)

    def _entries(self, handle):
        handle.seek(0)
        entries = []
        for line in handle.read().splitlines():
            words = line.split()
            if len(words) in (3, 4) and alive(int(words[0])):
                entries.append((int(words[0]), words[1], int(words[2]), len(words) == 4))
        return entries

    def _write(self, handle, entries):
        handle.seek(0)
        handle.truncate()
        handle.write("".join(f"{pid} {tag} {kb}{' waiting' if waiting else ''}\n"
                             for pid, tag, kb, waiting in entries))
        handle.flush()

    def take(self, kb, budget, tag):
        """Wait until kb fits; a job larger than the budget waits until no job holds memory."""
        me = (os.getpid(), tag)
        while True:
            with open(self.path, "r+") as handle:
                fcntl.flock(handle, fcntl.LOCK_EX)
                entries = self._entries(handle)
                held = sum(e[2] for e in entries if not e[3])
                ahead = 0
                for entry in entries:
                    if entry[3] and (entry[0], entry[1]) == me:
                        break
                    if entry[3]:
                        ahead += entry[2]
                others = [e for e in entries if (e[0], e[1]) != me]
                if held == 0 or held + ahead + kb <= budget:
                    self._write(handle, others + [(me[0], tag, kb, False)])
                    return
                if len(others) == len(entries):
                    self._write(handle, entries + [(me[0], tag, kb, True)])
            time.sleep(2)

    def give(self, tag):
        with open(self.path, "r+") as handle:
            fcntl.flock(handle, fcntl.LOCK_EX)
            entries = self._entries(handle)
            self._write(handle, [e for e in entries if (e[0], e[1]) != (os.getpid(), tag)])


class Tokens:
    """Extra cores from make's jobserver; none outside a parallel make."""

    def __init__(self):
        self.fd = None
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth=fifo:"):
                self.fd = os.open(word.split(":", 1)[1], os.O_RDWR | os.O_NONBLOCK)
        self.held = []

    def take(self, count):
        while self.fd is not None and len(self.held) < count:
            select.select([self.fd], [], [])
            try:
                self.held.append(os.read(self.fd, 1))
            except BlockingIOError:
                pass

    def give(self):
        while self.held:
            os.write(self.fd, self.held.pop())


class Slot:
    """Memory and cores for one job: the caller's own token plus cores - 1 from make."""

    def __init__(self, kb, cores=1, tag="job"):
        self.kb = kb
        self.cores = cores
        self.tag = tag
        self.nested = os.environ.get(HELD) == "1"
        self.ledger = None if self.nested else Ledger(pool_dir())
        self.tokens = Tokens() if (cores > 1 and not self.nested) else None

    def __enter__(self):
        if self.ledger:
            self.ledger.take(self.kb, memory_budget_kb(), self.tag)
        if self.tokens:
            self.tokens.take(self.cores - 1)
        return self

    def __exit__(self, *exc):
        if self.tokens:
            self.tokens.give()
        if self.ledger:
            self.ledger.give(self.tag)


class Share:
    """Cores and memory for the jobs that one runner starts itself: its own slot of make,
    more from make's jobserver, and the memory ledger. Without a jobserver the runner
    counts the cores this process may use."""

    def __init__(self):
        self.cores = len(os.sched_getaffinity(0))
        # a runner may keep its jobs to a share of the cores (POOL_SHARE_CORES), so that
        # make's own jobs, such as the top-level Verilator build, still find free slots
        self.limit = max(1, int(os.environ.get("POOL_SHARE_CORES", self.cores)))
        self.tokens = Tokens()
        self.own_free = True
        self.busy = 0
        self.ledger = Ledger(pool_dir())
        self.budget = memory_budget_kb()
        self.lock = threading.Condition()

    def take(self, cores, kb, tag):
        """Blocks until the cores and the memory are free; gives the handle for give().
        The runner's own slot is used whenever it is free, also while a job waits for a
        token, so that no slot stands idle behind a job that needs two."""
        own = False
        extra = []
        limit = self.limit if self.tokens.fd is not None else min(self.limit, self.cores)
        with self.lock:
            self.lock.wait_for(lambda: self.busy == 0 or self.busy + cores <= limit)
            self.busy += cores
        while self.tokens.fd is not None and own + len(extra) < cores:
            with self.lock:
                if not own and self.own_free:
                    self.own_free = False
                    own = True
                    continue
            ready, _, _ = select.select([self.tokens.fd], [], [], 0.5)
            if ready:
                try:
                    extra.append(os.read(self.tokens.fd, 1))
                except BlockingIOError:
                    pass
        self.ledger.take(kb, self.budget, tag)
        return own, extra, cores, tag

    def give(self, handle):
        own, extra, cores, tag = handle
        self.ledger.give(tag)
        for token in extra:
            os.write(self.tokens.fd, token)
        with self.lock:
            self.busy -= cores
            if own:
                self.own_free = True
            self.lock.notify_all()

    @staticmethod
    def child_env():
        """The environment of a job's command, whose own children take no share again.
        Make's job slots are left out, because the runner has already taken the job's
        cores, and sby and make would otherwise take more of them."""
        env = dict(os.environ, **{HELD: "1"})
        for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
            env.pop(name, None)
        return env


def record(target, name, start, end, cpu, kb, status):
    folder = pool_dir() / "spans"
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / target, "a") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        handle.write(f"{name} {start:.1f} {end:.1f} {cpu:.1f} {kb} {status}\n")


def run(args):
    command = args.command
    nested = os.environ.get(HELD) == "1"
    # a runner that shares out the pool itself holds nothing for its own process
    with Slot(0 if args.share else args.kb, 1 if args.share else args.cores):
        start = time.time()
        env = dict(os.environ) if args.share else dict(os.environ, **{HELD: "1"})
        child = subprocess.Popen(command, env=env, start_new_session=True)
        # a stop of make reaches every process of the job
        for sig in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
            signal.signal(sig, lambda number, frame: os.killpg(child.pid, number))
        status = child.wait()
        end = time.time()
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    status = status if status >= 0 else 128 - status
    if not nested:
        record(args.target, args.name, start, end, usage.ru_utime + usage.ru_stime,
               usage.ru_maxrss, status)
    if status and args.keep_going:
        print(f"pool: {args.target} job {args.name} failed, exit status {status}", flush=True)
        return 0
    return status


def done(args):
    """The target's time: from the start of its first job to the end of its last, and the
    summary's own time from --since. In a pool the summary may run long after the jobs.
    Without a status given, the target fails when a job failed or fewer than --expect ran."""
    path = pool_dir() / "spans" / args.target
    lines = path.read_text().splitlines() if path.exists() else []
    rows = [line.split() for line in lines]
    if args.status is None:
        failed = sorted({r[0] for r in rows if r[5] != "0"})
        for name in failed:
            print(f"FAIL  {args.target}: {name}")
        ran = len({r[0] for r in rows})
        if ran < args.expect:
            print(f"FAIL  {args.target}: {ran} of {args.expect} jobs ran")
        args.status = 1 if failed or ran < args.expect else 0
    now = time.time()
    start = min((float(r[1]) for r in rows), default=now)
    end = max((float(r[2]) for r in rows), default=now)
    summary = now - args.since if args.since else 0.0
    cpu = sum(float(r[3]) for r in rows)
    jobs = len({r[0] for r in rows})
    line = (f"make {args.target} took {end - start + summary:.0f} s from its first job, "
            f"{cpu:.0f} s of processor time in {jobs} job{'' if jobs == 1 else 's'}, "
            f"exit status {args.status}")
    (pool_dir() / f"{args.target}.status").write_text(f"{args.status}\n{line}\n")
    print(f"pool: {line}")
    return args.status


def order(_args):
    """Words 'name=cost' on stdin, where a cost may be a sum, product or max of numbers; the names,
    the highest cost first, ties by input order."""
    jobs = []
    for number, word in enumerate(sys.stdin.read().split()):
        name, cost = word.rsplit("=", 1)
        if not re.fullmatch(r"[0-9.+*,()max]+", cost):
            raise SystemExit(f"pool: cost of {name} is not a sum or max of numbers: {cost}")
        jobs.append((-float(eval(cost, {"__builtins__": {}, "max": max})), number, name))
    print(" ".join(name for _, _, name in sorted(jobs)))
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="verb", required=True)
    one = sub.add_parser("run")
    one.add_argument("target")
    one.add_argument("name")
    one.add_argument("kb", type=int)
    one.add_argument("--cores", type=int, default=1)
    one.add_argument("--share", action="store_true",
                     help="the command takes the cores and memory of its own jobs (Share)")
    one.add_argument("--keep-going", action="store_true",
                     help="exit 0 whatever the command's status, which the span keeps")
    # make's SHELL for the recipe lines of a target: each line is a job
    line = sub.add_parser("shell")
    line.add_argument("target")
    line.add_argument("name")
    line.add_argument("kb", type=int)
    end = sub.add_parser("done")
    end.add_argument("target")
    end.add_argument("status", type=int, nargs="?")
    end.add_argument("--expect", type=int, default=0, help="jobs the target must have run")
    end.add_argument("--since", type=float, help="start of the summary, in seconds since 1970")
    sub.add_parser("order")
    # the command is everything after '--' (run) or after the memory (shell)
    argv = sys.argv[1:]
    command = []
    if argv[:1] == ["run"] and "--" in argv:
        command = argv[argv.index("--") + 1:]
        argv = argv[:argv.index("--")]
    elif argv[:1] == ["shell"]:
        command = argv[4:]
        argv = argv[:4]
    args = parser.parse_args(argv)
    args.command = command
    if args.verb == "shell":
        args.cores = 1
        args.share = False
        args.keep_going = False
        return run(args)
    return {"run": run, "done": done, "order": order}[args.verb](args)


if __name__ == "__main__":
    sys.exit(main())
