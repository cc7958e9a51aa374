#!/usr/bin/env python3
"""Prove a mutant row of mutants.tsv equivalent to the module without it.

Registers are matched by name, so the proof holds from any start state that the
two versions share. The exit status is zero only when every parameter set is
proven.
"""
import argparse
import concurrent.futures
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
from run import read_rows  # noqa: E402

FILE_LIST = Path("rtl/pzl_top.f")
NUM_STAGES_SOURCE = Path("rtl/pkg/pzl_pkg.sv")


def copy_rtl(destination):
    shutil.rmtree(destination, ignore_errors=True)
    destination.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", destination / "rtl")


def apply_row(row, copy):
    target = copy / row["file"]
    text = target.read_text().splitlines(keepends=True)
    # the nearest line with the row's text, as in run.py
    places = [i + 1 for i, line in enumerate(text) if line.strip() == row["old"]]
    if not places:
        raise SystemExit(f"{row['id']}: old text not found in {row['file']}")
    number = min(places, key=lambda place: abs(place - int(row["line"])))
    text[number - 1] = text[number - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(text))
    return number


def source_files(copy):
    files = []
    for line in (copy / FILE_LIST).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//"):
            files.append(str(copy / line))
    return files


def parameter_sets(module_text):
    # the top gives each stage its index, so a module that takes STAGE_ID is proven for every stage
    sets = [{}]
    if re.search(r"\bparameter\s+int\s+unsigned\s+STAGE_ID\b", module_text):
        package = (ROOT / NUM_STAGES_SOURCE).read_text()
        stages = int(re.search(r"NUM_STAGES\s*=\s*(\d+)", package).group(1))
        sets += [{"STAGE_ID": s} for s in range(1, stages)]
    others = set(re.findall(r"\bparameter\s+(?:\w+\s+)*?(\w+)\s*=", module_text)) - {"STAGE_ID"}
    return sets, sorted(others)


def read_design(name, module, files, parameters):
    overrides = " ".join(f"-G {key}={value}" for key, value in parameters.items())
    return "\n".join([
        f"read_slang -D SYNTHESIS --top {module} {overrides} {' '.join(files)}",
        f"hierarchy -top {module}",
        "proc",
        "flatten",
        "memory",
        "opt_clean",
        f"rename {module} {name}",
        f"design -stash {name}",
    ])


def proof_script(module, gold_files, gate_files, parameters, status):
    return "\n".join([
        read_design("gold", module, gold_files, parameters),
        read_design("gate", module, gate_files, parameters),
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "equiv_make gold gate equiv",
        "hierarchy -top equiv",
        # merging identical cells first leaves the solver little to do where the two are the same
        "opt_merge",
        "equiv_simple -undef",
        "equiv_induct -undef",
        f"tee -o {status} equiv_status",
        "equiv_status -assert",
        "",
    ])


def witness_script(module, gold_files, gate_files, parameters, vcd):
    # both copies start from zero, so a difference found here is a real one
    return "\n".join([
        read_design("gold", module, gold_files, parameters),
        read_design("gate", module, gate_files, parameters),
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter",
        "hierarchy -top miter",
        f"sat -seq 4 -set-init-zero -prove trigger 0 -show-inputs -dump_vcd {vcd} miter",
        "",
    ])


def prove(module, gold_files, gate_files, parameters, folder):
    folder.mkdir(parents=True, exist_ok=True)
    script = folder / "prove.ys"
    status = folder / "status.txt"
    script.write_text(proof_script(module, gold_files, gate_files, parameters, status))
    start = time.monotonic()
    result = subprocess.run(
        ["yosys", "-q", "-l", str(folder / "prove.log"), str(script)],
        capture_output=True, text=True,
    )
    seconds = time.monotonic() - start
    summary = status.read_text() if status.exists() else ""
    counts = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven", summary)
    passed = (result.returncode == 0 and counts is not None and int(counts.group(2)) == 0
              and "Equivalence successfully proven!" in summary)
    return passed, seconds, counts.groups() if counts else None, summary


def witness(module, gold_files, gate_files, parameters, folder):
    script = folder / "witness.ys"
    script.write_text(witness_script(module, gold_files, gate_files, parameters,
                                     folder / "witness.vcd"))
    subprocess.run(["yosys", "-q", "-l", str(folder / "witness.log"), str(script)],
                   capture_output=True, text=True)
    log = (folder / "witness.log").read_text(errors="replace")
    if "SAT proof finished - model found: FAIL!" in log:
        return f"difference from a zero start, see {folder / 'witness.log'} and witness.vcd"
    if "SAT proof finished - no model found: SUCCESS!" in log:
        return "no difference within 4 clocks from a zero start"
    return "bounded search gave no answer"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                        help="prove this one parameter set only")
    parser.add_argument("id")
    args = parser.parse_args()

    rows = [r for r in read_rows() if r["id"] == args.id]
    if not rows:
        raise SystemExit(f"{args.id}: no such row in mutants.tsv")
    row = rows[0]

    work = (ROOT / args.build / "equiv" / row["id"]).resolve()
    gold, gate = work / "gold", work / "gate"
    copy_rtl(gold)
    copy_rtl(gate)
    line = apply_row(row, gate)
    if (gold / row["file"]).read_text() == (gate / row["file"]).read_text():
        raise SystemExit(f"{row['id']}: the row changed nothing")
    if str(gate / row["file"]) not in source_files(gate):
        raise SystemExit(f"{row['id']}: {row['file']} is not in {FILE_LIST}")

    module_text = (gold / row["file"]).read_text()
    module = re.search(r"^\s*module\s+(\w+)", module_text, re.MULTILINE).group(1)
    sets, others = parameter_sets(module_text)
    print(f"{row['id']}: {row['file']} line {line}, top {module}")
    print(f"  gold: {row['old']}")
    print(f"  gate: {row['new']}")
    if others:
        print(f"  parameters proven at their defaults only: {', '.join(others)}")
    if args.set:
        sets = [dict(item.split("=", 1) for item in args.set)]
        print("  only the parameter set given on the command line is checked")

    gold_files, gate_files = source_files(gold), source_files(gate)

    def job(parameters):
        label = ",".join(f"{k}={v}" for k, v in parameters.items()) or "defaults"
        folder = work / label.replace("=", "_").replace(",", "_")
        return parameters, label, folder, prove(module, gold_files, gate_files, parameters,
                                                folder)

    start = time.monotonic()
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for parameters, label, folder, outcome in pool.map(job, sets):
            passed, seconds, counts, summary = outcome
            cells = f"{counts[0]} proven, {counts[1]} unproven" if counts else "no status"
            verdict = "PROVEN" if passed else "NOT PROVEN"
            print(f"  {label:12} {verdict:10} {seconds:7.1f} s  $equiv cells: {cells}")
            if not passed:
                failed += 1
                unproven = re.findall(r"Unproven \$equiv \S+ (.*)", summary)
                for signals in unproven[:8]:
                    print(f"    unproven: {signals}")
                print(f"    {witness(module, gold_files, gate_files, parameters, folder)}")
    total = time.monotonic() - start
    print(f"{row['id']}: {'equivalent' if not failed else 'not proven equivalent'}, "
          f"{len(sets) - failed} of {len(sets)} parameter sets proven, {total:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
