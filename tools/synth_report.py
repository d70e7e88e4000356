#!/usr/bin/env python3
"""Summarize a synthesis run: cells, flops, macros, slack and worst endpoints."""
import re
import sys
from collections import Counter
from pathlib import Path


def fail(message):
    print(f"FAIL synthesis report: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def main():
    if len(sys.argv) != 4:
        fail("usage: synth_report.py OUTDIR MACRO_REGEX PATHS")
    out = Path(sys.argv[1])
    macro_re = re.compile(sys.argv[2])
    paths = int(sys.argv[3])

    log = read(out / "synth.log")
    problems = [line for line in log.splitlines()
                if line.startswith("ERROR") or "[SDC-" in line]
    if problems:
        fail("synthesis log has errors or unread constraints:\n  "
             + "\n  ".join(problems))

    results = {}
    for line in read(out / "results.rpt").splitlines():
        match = re.match(r"^(cells|registers|area|worst slack|total negative slack)\s+(\S+)", line)
        if match:
            results[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in results:
            fail(f"no '{key}' in results.rpt")

    macros = Counter()
    seen_cells = False
    for line in read(out / "cells.rpt").splitlines():
        match = re.match(r"^\s*(\d+)\s+[\d.]+\s+(\S+)$", line)
        if match:
            seen_cells = True
            if macro_re.search(match.group(2)):
                macros[match.group(2)] += int(match.group(1))
    if not seen_cells:
        fail("no cell lines in cells.rpt")

    endpoints = [line for line in read(out / "endpoints.rpt").splitlines()
                 if line.startswith("Endpoint ")]
    if not endpoints and results["worst slack"] != "none":
        fail("no endpoints in endpoints.rpt")

    estimate = re.search(r"the clock of (\d+) ps is (met|missed) with (-?\d+) ps|"
                         r"the clock of (\d+) ps is missed by (\d+) ps", log)

    print(f"cells            {results['cells']}")
    print(f"flops            {results['registers']}")
    print(f"area             {results['area']} um2")
    print(f"macros           {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        shape = re.search(r"(\d+)x(\d+)$", name)
        words = f"  {shape.group(1)} words x {shape.group(2)} bits" if shape else ""
        print(f"  {count:5d}  {name}{words}")
    print(f"worst slack      {results['worst slack']} ps (ideal clock)")
    print(f"total neg. slack {results['total negative slack']} ps")
    if estimate:
        print(f"layout estimate  {estimate.group(0)}")
    print(f"worst {min(paths, len(endpoints))} setup endpoints:")
    for line in endpoints[:paths]:
        print(f"  {line[len('Endpoint '):]}")


if __name__ == "__main__":
    main()
