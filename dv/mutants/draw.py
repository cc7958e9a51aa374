#!/usr/bin/env python3
"""Draw mutant rows for one unit and append them to mutants.tsv.

Lines are drawn with shuf from a fixed random source, so a draw is repeatable.
Each drawn line gets the first fault of the operator list that applies to it,
the list being rotated by the row number so that the operators spread.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
NOTE = ("# deliberate test bugs: each row is a one-line fault applied only to a copy "
        "of the tree by run.py, never to the product")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# (name, pattern, replacement); each applies to the first match on the line
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("invert_if", r"\bif \((.*)\)(\s*begin)?\s*$", r"if (!(\1))\2"),
    ("lt_to_le", r" < (?!=)", " <= "),
    ("plus_one_to_two", r"\+ 1(?![\w'])", "+ 2"),
    ("minus_one_to_two", r"- 1(?![\w'])", "- 2"),
    ("sized_one_to_two", r"\+ 1'b1\b", "+ 2'd2"),
    ("stuck_one", r"1'b1", "1'b0"),
    ("stuck_zero", r"1'b0", "1'b1"),
    ("fill_zero_to_one", r"'0\b", "'1"),
    ("add_to_sub", r"(\w) \+ (\w)", r"\1 - \2"),
    ("drop_not", r"!(\w)", r"\1"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|busy|enable|en|state|kind|claim|credit|pending|"
    r"count|done|hold|flip|bank|run|hit|ack|we|re)\w*"
)


def changed_lines(path, since):
    """Line numbers of path that differ from the given git revision."""
    diff = subprocess.run(
        ["git", "diff", "-U0", since, "--", path.relative_to(ROOT).as_posix()],
        cwd=ROOT, capture_output=True, text=True, check=True,
    ).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        count = 1 if count == "" else int(count)
        numbers.update(range(int(start), int(start) + count))
    return numbers


def candidate_lines(unit_dir, pattern, since=None):
    """Lines of a unit's RTL that an operator can change, outside assertions."""
    out = []
    for path in sorted(unit_dir.glob(pattern)):
        allowed = changed_lines(path, since) if since else None
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if stripped.startswith("`endif"):
                    in_checks = False
                continue
            if not stripped or stripped.startswith("//"):
                continue
            if allowed is not None and number not in allowed:
                continue
            if re.match(r"(module|import|input|output|parameter|localparam|typedef|logic|end|begin)\b", stripped):
                continue
            if any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                cls = "control" if CONTROL_WORDS.search(text) else "data"
                out.append((path.relative_to(ROOT).as_posix(), number, cls, text))
    return out


def shuffled(items, seed):
    keys = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input=keys, capture_output=True, text=True, check=True,
    ).stdout.split()
    return [items[int(k)] for k in source]


def mutate(text, rotation):
    ops = OPERATORS[rotation % len(OPERATORS):] + OPERATORS[:rotation % len(OPERATORS)]
    for name, pattern, repl in ops:
        new, count = re.subn(pattern, repl, text, count=1)
        if count and new != text:
            return name, new
    return None, text


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines()[2:]:
        if line.strip():
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", help="folder under rtl/")
    parser.add_argument("count", type=int)
    parser.add_argument("test", help="test that must catch the unit's mutants")
    parser.add_argument("--seed", default="pozzuoli")
    parser.add_argument("--files", default="*.sv", help="file pattern inside the unit folder")
    parser.add_argument("--exclude", default="", help="file pattern to leave out")
    parser.add_argument("--since", default=None,
                        help="git revision; draw only from lines changed since it")
    args = parser.parse_args()

    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    lines = [c for c in candidate_lines(ROOT / "rtl" / args.unit, args.files, args.since)
             if (c[0], str(c[1])) not in taken
             and not (args.exclude and Path(c[0]).match(args.exclude))]
    if not lines:
        sys.exit(f"no candidate lines in rtl/{args.unit}")
    source = f"{args.seed}-{args.unit}-{args.files}" + (f"-{args.since}" if args.since else "")
    order = shuffled(lines, source)

    # half control, half data where the unit has both
    want_control = (args.count + 1) // 2
    control = [c for c in order if c[2] == "control"]
    data = [c for c in order if c[2] == "data"]
    picked = control[:want_control] + data[: args.count - min(want_control, len(control))]
    picked = picked[: args.count]

    next_id = 1 + max((int(r["id"][1:]) for r in rows), default=0)
    new_rows = []
    for offset, (path, number, cls, text) in enumerate(picked):
        name, new = mutate(text, next_id + offset)
        new_rows.append([f"M{next_id + offset:02d}", args.unit, path, str(number), cls,
                         text.strip(), new.strip(), args.test])

    header_needed = not TABLE.exists()
    with TABLE.open("a") as handle:
        if header_needed:
            handle.write(NOTE + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    for row in new_rows:
        print("\t".join(row))


if __name__ == "__main__":
    main()
