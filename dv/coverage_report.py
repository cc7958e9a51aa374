#!/usr/bin/env python3
"""Line, branch and cover-point report of a merged Verilator coverage file."""

import argparse
import collections
import fnmatch
import re
import sys


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text.rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if "\x02" in item)
            fields["count"] = int(count)
            points.append(fields)
    if not points:
        sys.exit(f"coverage: no coverage points in {path}")
    return points


def spanned_lines(point):
    lines = set()
    for span in point.get("S", point.get("l", "0")).split(","):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as rules:
        for number, text in enumerate(rules, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or not re.fullmatch(r"\d+(-\d+)?", parts[1]):
                sys.exit(f"coverage: {path}:{number}: expected FILE LINE[-LINE] [branch=ARM] REASON")
            first, _, last = parts[1].partition("-")
            arm, reason = None, parts[2]
            if reason.startswith("branch="):
                arm, _, reason = reason.partition(" ")
                arm = arm[len("branch="):]
            exclusions.append([parts[0], int(first), int(last or first), reason, 0, arm])
    return exclusions


def read_plan_points(path):
    names = []
    with open(path, encoding="utf-8") as plan:
        for text in plan:
            match = re.match(r"\s*\* - ``(c_\w+)``", text)
            if match:
                names.append(match.group(1))
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--skip", action="append", default=[], help="file left out of the figures")
    parser.add_argument("--holes", help="write the uncovered points here")
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions)
    plan_points = read_plan_points(args.plan)
    skipped = set(args.skip)

    # A source line is hit when any block or branch arm that spans it was hit, in any
    # instance and any test. A branch is one arm of an if or case.
    line_counts = collections.defaultdict(int)
    branch_counts = collections.defaultdict(int)
    covers = collections.Counter()
    for point in points:
        file_name = point.get("f", "")
        kind = point.get("t", "")
        if point.get("page", "").startswith("v_user"):
            covers[point.get("o", "")] += point["count"]
            continue
        if kind not in ("line", "branch") or not file_name.startswith("rtl/") or file_name in skipped:
            continue
        for line in spanned_lines(point):
            line_counts[(file_name, line)] = max(line_counts[(file_name, line)], point["count"])
        if kind == "branch":
            key = (file_name, int(point["l"]), point.get("n", ""), point.get("o", ""))
            branch_counts[key] += point["count"]

    excluded = 0
    excluded_hit = 0
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    holes = collections.defaultdict(list)
    for slot, counts in ((0, line_counts), (2, branch_counts)):
        for key, count in sorted(counts.items()):
            file_name, line = key[0], key[1]
            arm = key[3] if slot == 2 else None
            rule = next((r for r in exclusions
                         if fnmatch.fnmatch(file_name, r[0]) and r[1] <= line <= r[2]
                         and (r[5] is None or r[5] == arm)), None)
            if rule:
                rule[4] += 1
                excluded += 1
                if count:
                    print(f"coverage: excluded line or branch was hit: {file_name}:{line}")
                    excluded_hit += 1
                continue
            unit = file_name.split("/")[1]
            for name in (file_name, unit, "total"):
                totals[name][slot] += 1
                totals[name][slot + 1] += count > 0
            if not count:
                holes[file_name].append(f"{line} {'line' if slot == 0 else 'branch ' + key[3]}")

    unused = [r for r in exclusions if r[4] == 0]
    failed = excluded_hit > 0

    print(f"{'file or unit':44s} {'lines':>15s} {'branches':>15s}")
    for name in sorted(totals, key=lambda n: (n == "total", "/" not in n, n)):
        lines, lines_hit, branches, branches_hit = totals[name]
        print(f"{name:44s} {lines_hit:5d}/{lines:<5d} {percent(lines_hit, lines):5.1f} %"
              f" {branches_hit:5d}/{branches:<5d} {percent(branches_hit, branches):5.1f} %")
    lines, lines_hit, branches, branches_hit = totals["total"]
    print(f"{excluded} lines and branches excluded by {len(exclusions)} rules")
    for rule in unused:
        print(f"coverage: exclusion matches no point: {rule[0]} {rule[1]}")
        failed = True
    for kind, hit, total in (("line", lines_hit, lines), ("branch", branches_hit, branches)):
        if total == 0:
            print(f"coverage: no {kind} points in rtl/")
            failed = True
        elif percent(hit, total) < args.minimum:
            print(f"coverage: {kind} coverage {percent(hit, total):.1f} % is below {args.minimum:.0f} %")
            failed = True

    print()
    print(f"{'cover point':44s} {'hits':>10s}")
    if not plan_points:
        print("coverage: no cover points found in the test plan")
        failed = True
    for name in plan_points:
        if name not in covers:
            print(f"{name:44s} {'missing':>10s}")
            failed = True
        else:
            print(f"{name:44s} {covers[name]:10d}")
            failed = failed or covers[name] == 0
    for name in sorted(set(covers) - set(plan_points)):
        print(f"{name:44s} {covers[name]:10d} (not in the test plan)")

    if args.holes:
        with open(args.holes, "w", encoding="utf-8") as report:
            for file_name in sorted(holes):
                report.write(f"{file_name}\n")
                for hole in holes[file_name]:
                    report.write(f"  {hole}\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
