#!/usr/bin/env python3
"""Runs every mutant of the table against its catching tests, in parallel."""
import argparse
import concurrent.futures
import csv
import os
import re
import shlex
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
# Waived rows allowed per block. The group-by's rows are those of rtl/avh_gb_
# files, every other row is the join's.
MAX_WAIVED = 2
sys.path.insert(0, os.path.join(ROOT, "dv"))
from regress import parse_list  # noqa: E402


def build_command(tests, options):
    """Elaboration of every catching test, so a build error is told apart."""
    entries = {test["name"]: test for test in
               parse_list(os.path.join(ROOT, "dv/tests/regress.list"), ["default"])}
    steps = []
    for name in tests:
        test = entries[name]
        steps.append(options.elab_template.format(
            flist=test["flist"], top=test["top"], defines=test.get("defines", ""),
            args=test.get("args", "")))
    return " && ".join(steps)


def run_row(row, options):
    tests = row["catching_test"].split(",")
    pattern = "^(" + "|".join(tests) + ")$"
    test = ["python3", "dv/regress.py", "--list", "dv/tests/regress.list", "--only", pattern,
            "--builds", "default", "--sim", "poppy", "--jobs", "1", "--out", "build/mutant",
            "--template", options.template]
    command = ["bash", os.path.join(HERE, "run.sh"), row["id"], options.out,
               "--build", build_command(tests, options), "--"] + test
    start = time.time()
    result = subprocess.run(command, capture_output=True, text=True)
    words = result.stdout.split()
    outcome = words[-1] if result.returncode == 0 and words else "error"
    return row, outcome, result.stdout.strip() + result.stderr.strip(), time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--template", required=True)
    parser.add_argument("--elab-template", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", default="", help="regular expression of the mutant IDs to run")
    parser.add_argument("--first", default="",
                        help="catching test patterns, separated by spaces, whose mutants start first")
    options = parser.parse_args()
    options.out = os.path.abspath(options.out)

    with open(options.table) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if options.only:
        rows = [row for row in rows if re.fullmatch(options.only, row["id"])]
        if not rows:
            sys.exit(f"no mutant matches {options.only}")
    missing = [row["id"] for row in rows if not row["catching_test"]]
    if missing:
        sys.exit(f"no catching test named for {' '.join(missing)}")

    # Long runs first, so the pool does not end on one of them alone
    patterns = options.first.split()

    def rank(row):
        for index, pattern in enumerate(patterns):
            if re.search(pattern, row["catching_test"]):
                return index
        return len(patterns)

    survivors, waived, broken = [], [], []
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        for row, outcome, text, elapsed in pool.map(lambda row: run_row(row, options), sorted(rows, key=rank)):
            print(f"{row['id']} {row['unit']:<13} {outcome:<11} {row['file']}:{row['line']} ({elapsed:.0f} s)")
            moved = re.search(r"relocated from line \d+ to (\d+)", text)
            if moved:
                print(f"  relocated to line {moved.group(1)}, the table is out of date")
            if outcome == "killed":
                continue
            if outcome == "survived" and row.get("waiver"):
                waived.append(row["id"])
            elif outcome == "survived":
                survivors.append(row["id"])
            else:
                broken.append(row["id"])
                print("  " + text.replace("\n", "\n  "))
    killed = len(rows) - len(survivors) - len(waived) - len(broken)
    print(f"{killed} killed, {len(waived)} waived, {len(survivors)} survived, "
          f"{len(broken)} did not run, of {len(rows)}, wall time {time.time() - start:.0f} s")
    by_id = {row["id"]: row for row in rows}
    blocks = {}
    for name in waived:
        block = "group-by" if by_id[name]["file"].startswith("rtl/avh_gb_") else "join"
        blocks.setdefault(block, []).append(name)
    over = {block: names for block, names in blocks.items() if len(names) > MAX_WAIVED}
    for block, names in over.items():
        print(f"{block}: {len(names)} waived ({' '.join(names)}), at most {MAX_WAIVED}")
    if survivors or broken or over:
        sys.exit(1)


if __name__ == "__main__":
    main()
