#!/usr/bin/env python3
"""Write the RTL and bench file list of a top-level gate run.

Usage: gate_top_list.py TEST_LIST OUT [FILE...]

Expands the test's file list and its nested lists, leaves out the bound
checkers and cover points of dv/sva and dv/cover, which bind into modules that
a netlist replaces, and adds the given files at the end.
"""

import sys
from pathlib import Path

LEFT_OUT = ("dv/sva/", "dv/cover/")


def fail(message):
    sys.exit(f"gate_top_list.py: {message}")


def expand(list_file, lines):
    path = Path(list_file)
    if not path.is_file():
        fail(f"missing file list {list_file}")
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            name = line[3:].strip()
            if not name.startswith(LEFT_OUT):
                expand(name, lines)
        elif line.startswith("+"):
            lines.append(line)
        elif line.startswith("-"):
            fail(f"{list_file}: option {line} is not handled")
        elif not line.startswith(LEFT_OUT):
            lines.append(line)


def main():
    if len(sys.argv) < 3:
        print(__doc__.strip())
        return 2
    lines = []
    expand(sys.argv[1], lines)
    lines += sys.argv[3:]
    for name in lines:
        if not name.startswith("+") and not Path(name).is_file():
            fail(f"missing file {name}")
    Path(sys.argv[2]).write_text("\n".join(lines) + "\n")
    print(f"gate_top_list.py: {len(lines)} lines from {sys.argv[1]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
