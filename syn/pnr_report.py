#!/usr/bin/env python3
"""Print the layout figures of each unit from the flow's reports.

Usage: pnr_report.py BUILD_PNR_DIR UNIT...

Exits 1 when a report is missing or a line is not understood, and when a unit
has negative slack, an unrouted net, a routing DRC violation or no equivalence
proof. The reset port's paths must be timed to every endpoint that it reaches,
at both corners, with no negative slack.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"(-?\d+(?:\.\d+)?)"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def parse_final(path):
    figures = {}
    corner = None
    slacks = []
    for line in read(path):
        text = line.strip()
        if not text or set(text) == {"-"} or text.startswith("Group"):
            continue
        if text.startswith("design "):
            continue
        if text == "reset_port none":
            figures["reset_port"] = False
            continue
        match = re.fullmatch(r"reset_endpoints (\d+)", text)
        if match:
            figures["reset_endpoints"] = int(match.group(1))
            continue
        match = re.fullmatch(r"reset_(setup|hold) (\w+) (untimed|" + NUMBER[1:-1] + r") (\d+)", text)
        if match:
            kind, name, slack, count = match.groups()
            figures[f"reset_{kind}_{name}"] = None if slack == "untimed" else float(slack)
            figures[f"reset_{kind}_count_{name}"] = int(count)
            continue
        match = re.fullmatch(r"corner (\w+)", text)
        if match:
            corner = match.group(1)
            slacks = []
            continue
        match = re.fullmatch(r"\S+\s+" + NUMBER, text)
        if match and corner and not re.match(r"(signal_nets|unrouted_nets|cells|macros|area|clock_to_output_min) ", text):
            slacks.append(float(match.group(1)))
            # setup first, then hold, one path group each
            if len(slacks) == 1:
                figures[f"setup_{corner}"] = slacks[0]
            elif len(slacks) == 2:
                figures[f"hold_{corner}"] = slacks[1]
            else:
                raise ReportError(f"{path}: more than one path group in corner {corner}: {text}")
            continue
        match = re.fullmatch(r"(signal_nets|unrouted_nets|cells|macros|area|clock_to_output_min) " + NUMBER, text)
        if match:
            figures[match.group(1)] = float(match.group(2))
            continue
        match = re.fullmatch(r"clock_latency (\w+) " + NUMBER + " " + NUMBER, text)
        if match:
            figures[f"latency_min_{match.group(1)}"] = float(match.group(2))
            figures[f"latency_max_{match.group(1)}"] = float(match.group(3))
            continue
        match = re.fullmatch(r"hold_time_max (\w+) " + NUMBER, text)
        if match:
            figures[f"hold_time_{match.group(1)}"] = float(match.group(2))
            continue
        raise ReportError(f"{path}: line not understood: {text}")
    for key in [f"{kind}_{c}" for c in CORNERS for kind in ("setup", "hold")] + [
        "unrouted_nets",
        "cells",
        "macros",
        "area",
    ]:
        if key not in figures:
            raise ReportError(f"{path}: no {key}")
    if figures.get("reset_port", True):
        keys = ["reset_endpoints"] + [f"reset_{kind}_{c}" for c in CORNERS for kind in ("setup", "hold")]
        for key in keys:
            if key not in figures:
                raise ReportError(f"{path}: no {key}")
    return figures


def reset_faults(figures):
    """Why the reset paths fail, or an empty list. A reset port that reaches no endpoint has no path."""
    if not figures.get("reset_port", True) or figures["reset_endpoints"] == 0:
        return []
    faults = []
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures[f"reset_{kind}_{corner}"]
            count = figures[f"reset_{kind}_count_{corner}"]
            if slack is None:
                faults.append(f"{kind} {corner} untimed")
            elif slack < 0:
                faults.append(f"{kind} {corner} negative")
            if count < figures["reset_endpoints"]:
                faults.append(f"{kind} {corner} times {count} of {figures['reset_endpoints']} endpoints")
    return faults


def count_drc(path):
    count = 0
    for line in read(path):
        if line.startswith("violation type:"):
            count += 1
    return count


def check_route_log(path):
    # the last count the router printed must agree with the drc report
    last = None
    for line in read(path):
        match = re.search(r"Number of violations = (\d+)", line)
        if match:
            last = int(match.group(1))
    if last is None:
        raise ReportError(f"{path}: no violation count")
    return last


def synth_cells(path):
    for line in read(path):
        match = re.fullmatch(r"\s*(\d+)\s+" + NUMBER + r"\s+cells", line)
        if match:
            return int(match.group(1))
    raise ReportError(f"{path}: no cell count")


def unit_figures(root, unit):
    base = root / unit / "flow"
    reports = base / "reports" / "asap7" / unit / "base"
    figures = parse_final(reports / "pzl_final.rpt")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    logged = check_route_log(base / "logs" / "asap7" / unit / "base" / "5_2_route.log")
    if logged != figures["drc"]:
        raise ReportError(f"{unit}: router log counts {logged} violations, report {figures['drc']}")
    figures["synth_cells"] = synth_cells(root / unit / "synth" / "stat.txt")
    netlist = base / "results" / "asap7" / unit / "base" / "6_final.v"
    proof = root / unit / "equiv.done"
    figures["equiv"] = (
        proof.is_file() and netlist.is_file() and proof.stat().st_mtime >= netlist.stat().st_mtime
    )
    return figures


def main():
    if len(sys.argv) < 3:
        print(__doc__.strip())
        return 2
    root = Path(sys.argv[1])
    failed = False
    header = (
        f"{'unit':<18} {'synth':>7} {'cells':>7} {'area um2':>9} {'setup WC':>9} {'hold WC':>8} "
        f"{'setup BC':>9} {'hold BC':>8} {'unrouted':>8} {'drc':>5}  equivalence"
    )
    print(header)
    clocks = []
    resets = []
    for unit in sys.argv[2:]:
        try:
            f = unit_figures(root, unit)
        except ReportError as error:
            print(f"{unit:<18} error: {error}")
            failed = True
            continue
        print(
            f"{unit:<18} {f['synth_cells']:>7} {int(f['cells']):>7} {f['area']:>9.1f} "
            f"{f['setup_WC']:>9.1f} {f['hold_WC']:>8.1f} {f['setup_BC']:>9.1f} {f['hold_BC']:>8.1f} "
            f"{int(f['unrouted_nets']):>8} {f['drc']:>5}  {'proved' if f['equiv'] else 'not proved'}"
        )
        if "latency_min_BC" in f:
            clocks.append(
                f"{unit:<18} {f['latency_min_BC']:>5.1f} to {f['latency_max_BC']:>5.1f}"
                f" {f['hold_time_BC']:>9.1f} {f.get('clock_to_output_min', float('nan')):>9.1f}"
            )
        faults = reset_faults(f)
        if not f.get("reset_port", True):
            resets.append(f"{unit:<18} no reset port")
        elif f["reset_endpoints"] == 0:
            resets.append(f"{unit:<18} {0:>9}  no path")
        else:
            cells = []
            for c in CORNERS:
                for kind in ("setup", "hold"):
                    slack = f[f"reset_{kind}_{c}"]
                    cells.append(f"{'untimed' if slack is None else format(slack, '.1f'):>9}")
            resets.append(
                f"{unit:<18} {f['reset_endpoints']:>9} {' '.join(cells)}" + (f"  {', '.join(faults)}" if faults else "")
            )
        slacks = [f[f"{kind}_{c}"] for c in CORNERS for kind in ("setup", "hold")]
        if min(slacks) < 0 or f["unrouted_nets"] or f["drc"] or not f["equiv"] or faults:
            failed = True
    if resets:
        print(
            f"\n{'reset (i_rst_n)':<18} {'endpoints':>9} {'setup WC':>9} {'hold WC':>9} {'setup BC':>9} {'hold BC':>9}"
        )
        print("\n".join(resets))
    if clocks:
        print(f"\n{'fast corner (BC)':<18} {'clock latency':>14} {'hold time':>9} {'clk to Q':>9}")
        print("\n".join(clocks))
    print("slack and times in ps; pnr " + ("failed" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
