#!/usr/bin/env python3
"""Runs the regression list in parallel and prints one line per test."""
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time


def parse_list(path, builds):
    tests = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = dict(item.split("=", 1) for item in shlex.split(line))
            for key in ("name", "flist", "top"):
                if key not in fields:
                    sys.exit(f"{path}:{number}: missing {key}")
            build = fields.get("build", "both")
            for variant in ("default", "reduced"):
                if build not in ("both", variant) or variant not in builds:
                    continue
                test = dict(fields)
                test["variant"] = variant
                tests.append(test)
    return tests


def run_one(test, template, outdir, timeout, randinit_template):
    tag = f"{test['name']}.{test['variant']}"
    folder = os.path.join(outdir, tag)
    os.makedirs(folder, exist_ok=True)
    defines = test.get("defines", "")
    if test["variant"] == "reduced":
        defines = (defines + " -DAVH_REDUCED").strip()
    extra = test.get("extra", "")
    if test.get("randinit"):
        for module in test["randinit"].split(","):
            extra += " " + randinit_template.format(module=module, seed=test.get("seed", "1"))
        extra = extra.strip()
    command = template.format(
        flist=os.path.abspath(test["flist"]),
        top=test["top"],
        seed=test.get("seed", "1"),
        defines=defines,
        args=test.get("args", ""),
        extra=extra,
        folder=os.path.abspath(folder),
    )
    start = time.time()
    log_path = os.path.join(folder, "run.log")
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(command, shell=True, cwd=folder, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        status = result.returncode
    except subprocess.TimeoutExpired:
        status = "timeout"
    elapsed = time.time() - start
    with open(log_path, errors="replace") as log:
        text = log.read()
    expected = test.get("pass", test["name"])
    passed = status == 0 and re.search(rf"^PASS {re.escape(expected)}\b", text, re.M)
    perf = re.findall(r"^PERF .*$", text, re.M)
    return tag, bool(passed), status, elapsed, perf, log_path, test.get("known", "")


def order(tests, patterns):
    """Tests matching the earliest pattern first, otherwise in list order."""
    def rank(test):
        for index, pattern in enumerate(patterns):
            if re.search(pattern, test["name"]):
                return index
        return len(patterns)
    return sorted(tests, key=rank)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--template", required=True)
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--builds", default="default,reduced")
    parser.add_argument("--only", default="")
    parser.add_argument("--timeout", type=int, default=3000)
    parser.add_argument("--randinit-template", default="")
    parser.add_argument("--first", default="",
                        help="name patterns, separated by spaces, of the tests to start first, in that order")
    options = parser.parse_args()

    tests = parse_list(options.list, options.builds.split(","))
    if options.only:
        pattern = re.compile(options.only)
        tests = [test for test in tests if pattern.search(test["name"])]
    if not tests:
        sys.exit("no test selected")
    tests = order(tests, options.first.split())
    start = time.time()

    failed = known = passed = 0
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = [pool.submit(run_one, test, options.template, options.out, options.timeout,
                               options.randinit_template)
                   for test in tests]
        for future in concurrent.futures.as_completed(futures):
            tag, ok, status, elapsed, perf, log_path, known_reason = future.result()
            for line in perf:
                print(f"  {tag}: {line}")
            if ok:
                passed += 1
                print(f"PASS  {tag} ({elapsed:.0f} s)")
            elif known_reason:
                known += 1
                print(f"KNOWN {tag} ({elapsed:.0f} s, status {status}): {known_reason}")
            else:
                failed += 1
                print(f"FAIL  {tag} ({elapsed:.0f} s, status {status}): {log_path}")
            sys.stdout.flush()
    if known:
        print(f"{known} known issues failed as listed")
    print(f"{passed} passed, {failed} failed, wall time {time.time() - start:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
