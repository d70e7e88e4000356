#!/usr/bin/env python3
"""Draw the mutant lines once: half control logic, half datapath."""
import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

# Fault operators in a fixed order: (kind, pattern, replacement).
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("plus_to_minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus_to_plus", r"(?<=\s)-(?=\s)", "+"),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("const_plus_one", r"(?<=[=<>+\-*] )(\d+)\b(?!')", None),
]

CONTROL = re.compile(
    r"valid|ready|state|_q\b.*(?:==|!=)|count|ptr|credit|full|empty|busy|free|grant|"
    r"req\b|open|pending|queued|last|done|stall|hit|alloc|push|pop|advance|owner|phase|stop",
    re.I)
DATAPATH = re.compile(
    r"data|key|payload|hash|addr|image|slot|index|tuple|bucket|record|beat|mix|prod|sum|"
    r"epoch|bump|match|mask|lane|word|bits|shift|next|tag|seq|base|limit", re.I)
SKIP = re.compile(r"^\s*(//|/\*|\*|`|import|module|endmodule|input|output|parameter|"
                  r"localparam|typedef|function|endfunction|package|logic\s|"
                  r"[a-z_]+_t\s+\w+;|assert|cover|property|end\b|begin\b|else\s*begin\b|"
                  r"for\s*\()|rst_n|begin\s*:\s*g_")
UNITS = [
    ("avh_gb_agg_", "aggregation engine"), ("avh_gb_apply", "aggregation engine"),
    ("avh_gb_scan_", "scan engine"), ("avh_gb_collector", "record collector"),
    ("avh_gb_channel", "group-by channel"), ("avh_gb_ingress", "group-by ingress"),
    ("avh_gb_control", "group-by control"), ("avh_gb_csr", "group-by control"),
    ("avh_gb_counters", "group-by control"),
    ("avh_build_", "build engine"), ("avh_probe_", "probe engine"),
    ("avh_router", "router"), ("avh_ingress", "ingress"), ("avh_hash_mix", "ingress"),
    ("avh_result_collector", "collector"), ("avh_control", "control"),
    ("avh_csr", "control"), ("avh_job_counters", "control"), ("avh_err_capture", "control"), ("avh_bloom", "bloom"),
    ("avh_predicate", "predicate"), ("avh_channel", "channel"), ("avh_port_mux", "channel"),
]


def unit_of(path):
    for prefix, unit in UNITS:
        if path.name.startswith(prefix):
            return unit
    return path.stem


def mutate(text, number):
    """Pick one applicable operator by line number and apply it once."""
    code = text.split("//", 1)[0]
    usable = [op for op in OPERATORS if re.search(op[1], code)]
    if not usable:
        return None
    name, pattern, replacement = usable[number % len(usable)]
    match = re.search(pattern, code)
    new = replacement if replacement is not None else str(int(match.group(1)) + 1)
    return name, code[:match.start()] + new + text[match.end():]


def candidates(files):
    lines = []
    for path in files:
        in_assertions = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if "// ASSERTIONS" in text:
                in_assertions = True
            if in_assertions or SKIP.match(text) or not text.strip():
                continue
            result = mutate(text, number)
            code = text.split("//", 1)[0]
            if CONTROL.search(code):
                kind = "control"
            elif DATAPATH.search(code):
                kind = "datapath"
            else:
                continue
            if result:
                lines.append((kind, path, number, text, *result))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("files", nargs="+", type=Path)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--out", type=Path, default=Path(__file__).with_name("mutants.tsv"))
    parser.add_argument("--seed", default="artvin-hj mutants")
    parser.add_argument("--add", type=int, default=0, help="rows to add to an existing table")
    parser.add_argument("--kind", choices=["control", "datapath"], default=None)
    options = parser.parse_args()
    existing = []
    if options.out.exists() and not options.add:
        sys.exit(f"{options.out} exists: the lines are drawn once (use --add to draw more rows)")
    if options.add:
        existing = options.out.read_text().splitlines()
        used = {tuple(line.split("\t")[1:3]) for line in existing[1:]}
        options.count = options.add

    pool = candidates(options.files)
    if options.add:
        pool = [line for line in pool if (str(line[1]), str(line[2])) not in used]
        options.seed += f" add {len(existing) - 1}"
    rows = []
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        source.write_text((options.seed + "\n") * 100000)
        shares = (("control", options.count // 2),
                  ("datapath", options.count - options.count // 2))
        if options.kind:
            shares = ((options.kind, options.count),)
        for kind, share in shares:
            keys = [f"{index}" for index, line in enumerate(pool) if line[0] == kind]
            if len(keys) < share:
                sys.exit(f"only {len(keys)} {kind} lines to draw from")
            drawn = subprocess.run(["shuf", "-n", str(share), f"--random-source={source}"],
                                   input="\n".join(keys) + "\n", text=True,
                                   capture_output=True, check=True).stdout.split()
            rows += [pool[int(index)] for index in drawn]

    first = 1
    with options.out.open("a" if options.add else "w") as table:
        if options.add:
            first = int(existing[-1].split("\t")[0][1:]) + 1
        else:
            table.write("id\tfile\tline\tunit\tkind\toperator\told\tnew\tcatching_test\twaiver\n")
        for number, (kind, path, line, old, operator, new) in enumerate(rows, first):
            table.write(f"m{number:02d}\t{path}\t{line}\t{unit_of(path)}\t{kind}\t{operator}\t"
                        f"{old.strip()}\t{new.strip()}\t\t\n")
    print(f"{len(rows)} mutants written to {options.out}")


if __name__ == "__main__":
    main()
