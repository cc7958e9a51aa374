#!/usr/bin/env python3
"""Worst setup slack of synthesis runs and stage joins, read from the tools' own output.

Usage:
  check_slack.py synth NAME=LOG...
  check_slack.py boundary ALLOWANCE NAME=REPORT...

synth reads the FLOW-040 note of each gatesyn log, which gives the slack of the
estimate of the layout. boundary reads the two slack_only reports that
syn/stage_boundary.tcl adds to its report under laypnr: the paths through the
join must keep ALLOWANCE ps, and every path of the pair must keep 0. Exits 1 on
a missing file, a figure that is not found or not understood, or a slack below
its limit.
"""

import re
import sys
from pathlib import Path

NUMBER = r"(-?\d+(?:\.\d+)?)"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        return path.read_text().splitlines()
    except (OSError, UnicodeDecodeError) as error:
        raise ReportError(f"{path}: unreadable ({error})") from error


def synth_slack(path):
    notes = [line for line in read(path) if "[FLOW-040]" in line]
    if len(notes) != 1:
        raise ReportError(f"{path}: {len(notes)} FLOW-040 notes, expected one")
    note = notes[0]
    match = re.search(r"the clock of \S+ ps is met with " + NUMBER + r" ps to spare", note)
    if match:
        return float(match.group(1))
    match = re.search(r"the clock of \S+ ps is missed by " + NUMBER + r" ps", note)
    if match:
        return -float(match.group(1))
    raise ReportError(f"{path}: FLOW-040 not understood: {note.strip()}")


def slack_only(lines, start, path):
    # after the marker: a header line starting with Group, a rule, then one line per path group
    rows = [(number, line.strip()) for number, line in enumerate(lines[start:], start + 1)]
    rows = [(number, text) for number, text in rows if text]
    if len(rows) < 2 or not rows[0][1].startswith("Group") or set(rows[1][1]) != {"-"}:
        raise ReportError(f"{path}: no slack_only report after line {start}")
    slacks = []
    for number, text in rows[2:]:
        if text.startswith("slack_"):
            break
        match = re.fullmatch(r"\S+\s+" + NUMBER, text)
        if not match:
            raise ReportError(f"{path}: line {number} not understood: {text}")
        slacks.append(float(match.group(1)))
    if not slacks:
        raise ReportError(f"{path}: slack_only report after line {start} holds no path group")
    return min(slacks)


def boundary_slacks(path):
    lines = read(path)
    figures = {}
    for number, line in enumerate(lines):
        match = re.fullmatch(r"slack_(join|pair)", line.strip())
        if match:
            if match.group(1) in figures:
                raise ReportError(f"{path}: two reports of {line.strip()}")
            figures[match.group(1)] = slack_only(lines, number + 1, path)
    for key in ("join", "pair"):
        if key not in figures:
            raise ReportError(f"{path}: no slack_{key} report")
    return figures


def named(args):
    pairs = []
    for arg in args:
        name, sep, file = arg.partition("=")
        if not sep or not name or not file:
            raise SystemExit(f"check_slack.py: expected NAME=FILE, got {arg}")
        pairs.append((name, Path(file)))
    if not pairs:
        raise SystemExit("check_slack.py: nothing to check")
    return pairs


def check_synth(args):
    failed = False
    print(f"{'netlist':<20} {'slack (ps)':>10}")
    for name, log in named(args):
        try:
            slack = synth_slack(log)
        except ReportError as error:
            print(f"{name:<20} error: {error}")
            failed = True
            continue
        verdict = "" if slack >= 0 else "  negative"
        failed |= slack < 0
        print(f"{name:<20} {slack:>10.1f}{verdict}")
    print("synthesis slack " + ("failed" if failed else "passed"))
    return 1 if failed else 0


def check_boundary(args):
    if not args:
        raise SystemExit("check_slack.py: boundary needs the allowance in ps")
    try:
        allowance = float(args[0])
    except ValueError:
        raise SystemExit(f"check_slack.py: allowance {args[0]} is not a number")
    failed = False
    print(f"{'join':<10} {'through the join (ps)':>22} {'whole pair (ps)':>16}")
    for name, report in named(args[1:]):
        try:
            figures = boundary_slacks(report)
        except ReportError as error:
            print(f"{name:<10} error: {error}")
            failed = True
            continue
        faults = []
        if figures["join"] < allowance:
            faults.append(f"join below the {allowance:g} ps allowance")
        if figures["pair"] < 0:
            faults.append("negative slack in the pair")
        failed |= bool(faults)
        print(f"{name:<10} {figures['join']:>22.1f} {figures['pair']:>16.1f}" + (f"  {', '.join(faults)}" if faults else ""))
    print("boundary timing " + ("failed" if failed else "passed"))
    return 1 if failed else 0


def main():
    if len(sys.argv) < 2 or sys.argv[1] not in ("synth", "boundary"):
        print(__doc__.strip())
        return 2
    if sys.argv[1] == "synth":
        return check_synth(sys.argv[2:])
    return check_boundary(sys.argv[2:])


if __name__ == "__main__":
    sys.exit(main())
