#!/usr/bin/env python3
"""Runs the regression list in parallel and prints one line per test."""
import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vh", ".c", ".h")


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


# COMPILE CACHE
# Every test of one configuration (file list, top, defines, parameters and
# random-start modules) shares one cache folder. Its name holds a hash of the
# configuration and of every source file the configuration can read, so an
# edited file always leads to a new folder and a fresh compile.

def list_sources(flist, seen=None):
    """Files named by a file list, its nested lists, and every source file in its include folders and its own folder."""
    seen = set() if seen is None else seen
    flist = os.path.abspath(flist)
    if flist in seen:
        return []
    seen.add(flist)
    base = os.path.dirname(flist)
    files = [flist]
    folders = {base}
    with open(flist) as handle:
        words = shlex.split(handle.read(), comments=True)
    index = 0
    while index < len(words):
        word = words[index]
        index += 1
        if word in ("-F", "-f", "-v", "-y", "-I", "-incdir"):
            if index >= len(words):
                sys.exit(f"{flist}: {word} without an argument")
            value = os.path.join(base, words[index])
            index += 1
            if word in ("-F", "-f"):
                files += list_sources(value, seen)
            elif word == "-v":
                files.append(value)
            else:
                folders.add(value)
        elif word.startswith("+incdir+"):
            folders.update(os.path.join(base, part) for part in word[len("+incdir+"):].split("+") if part)
        elif word.startswith(("+", "-")):
            continue
        else:
            files.append(os.path.join(base, word))
    for folder in sorted(folders):
        if not os.path.isdir(folder):
            sys.exit(f"{flist}: no folder {folder}")
        files += [os.path.join(folder, name) for name in sorted(os.listdir(folder))
                  if name.endswith(SOURCE_SUFFIXES)]
    return files


def compile_options(test):
    """Everything of a test that changes what is compiled: all but its plusargs and seed."""
    defines = test.get("defines", "")
    if test["variant"] == "reduced":
        defines = (defines + " -DAVH_REDUCED").strip()
    args = [word for word in shlex.split(test.get("args", "")) if not word.startswith("+")]
    return [os.path.abspath(test["flist"]), test["top"], defines, " ".join(args), test.get("extra", ""),
            test.get("randinit", "")]


def cache_folder(root, test, template, digests):
    config = hashlib.sha256("\0".join(compile_options(test) + [template]).encode()).hexdigest()[:12]
    content = hashlib.sha256()
    for path in sorted(set(os.path.abspath(p) for p in list_sources(test["flist"]))):
        if path not in digests:
            try:
                with open(path, "rb") as handle:
                    digests[path] = hashlib.sha256(handle.read()).hexdigest()
            except OSError as error:
                sys.exit(f"compile cache: cannot read {path}: {error}")
        content.update(f"{path}\0{digests[path]}\n".encode())
    return os.path.join(root, f"{test['top']}-{config}-{content.hexdigest()[:16]}")


def prune_caches(root, folders):
    """Removes the folders of the same configurations built from other sources."""
    keep = set(os.path.basename(folder) for folder in folders)
    prefixes = set(name.rsplit("-", 1)[0] + "-" for name in keep)
    if not os.path.isdir(root):
        return
    for name in os.listdir(root):
        if name not in keep and any(name.startswith(prefix) for prefix in prefixes):
            shutil.rmtree(os.path.join(root, name), ignore_errors=True)


# RUNS

def child_seconds(usage):
    return usage.ru_utime + usage.ru_stime


def run_command(command, folder, log_path, timeout):
    """Runs a shell command in its own process group; returns its status and CPU seconds."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, shell=True, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
    expired = threading.Event()

    def expire():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, expire)
    timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
    code = os.waitstatus_to_exitcode(status)
    return ("timeout" if expired.is_set() else code), child_seconds(usage)


def fill(template, test, folder, cache, randinit_template):
    defines = test.get("defines", "")
    if test["variant"] == "reduced":
        defines = (defines + " -DAVH_REDUCED").strip()
    extra = test.get("extra", "")
    if test.get("randinit"):
        for module in test["randinit"].split(","):
            extra += " " + randinit_template.format(module=module, seed=test.get("seed", "1"))
        extra = extra.strip()
    return template.format(
        flist=os.path.abspath(test["flist"]),
        top=test["top"],
        seed=test.get("seed", "1"),
        defines=defines,
        args=test.get("args", ""),
        extra=extra,
        folder=os.path.abspath(folder),
        cache=os.path.abspath(cache),
    )


def run_one(test, template, outdir, timeout, randinit_template, cache):
    tag = f"{test['name']}.{test['variant']}"
    folder = os.path.join(outdir, tag)
    os.makedirs(folder, exist_ok=True)
    own_cache = cache is None
    if own_cache:
        cache = os.path.join(folder, "cache")
        shutil.rmtree(cache, ignore_errors=True)
    command = fill(template, test, folder, cache, randinit_template)
    start = time.time()
    log_path = os.path.join(folder, "run.log")
    status, cpu = run_command(command, folder, log_path, timeout)
    elapsed = time.time() - start
    if own_cache:
        shutil.rmtree(cache, ignore_errors=True)
    with open(log_path, errors="replace") as log:
        text = log.read()
    expected = test.get("pass", test["name"])
    passed = status == 0 and re.search(rf"^PASS {re.escape(expected)}\b", text, re.M)
    perf = re.findall(r"^PERF .*$", text, re.M)
    return tag, bool(passed), status, elapsed, cpu, perf, log_path, test.get("known", "")


def order(tests, patterns, seconds):
    """Longest first by the CPU times of the last run when every test has one, else by the earliest
    matching pattern, then in list order."""
    tags = [f"{test['name']}.{test['variant']}" for test in tests]
    if all(tag in seconds for tag in tags):
        return [test for _, test in sorted(zip(tags, tests), key=lambda pair: -seconds[pair[0]])]

    def rank(test):
        for index, pattern in enumerate(patterns):
            if re.search(pattern, test["name"]):
                return index
        return len(patterns)
    return sorted(tests, key=rank)


def read_times(path):
    seconds = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    seconds[words[0]] = float(words[1])
    return seconds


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
    parser.add_argument("--long", default="",
                        help="name pattern of the long tests, which run with --long-template")
    parser.add_argument("--long-template", default="")
    parser.add_argument("--cache", default="",
                        help="folder of the shared compile caches, one per configuration; "
                             "without it every test compiles on its own")
    options = parser.parse_args()

    tests = parse_list(options.list, options.builds.split(","))
    if options.only:
        pattern = re.compile(options.only)
        tests = [test for test in tests if pattern.search(test["name"])]
    if not tests:
        sys.exit("no test selected")
    times_path = os.path.join(options.out, "cpu-times.txt")
    recorded = read_times(times_path)
    tests = order(tests, options.first.split(), recorded)
    for test in tests:
        is_long = options.long and options.long_template and re.search(options.long, test["name"])
        test["template"] = options.long_template if is_long else options.template
    start = time.time()

    caches = {}
    if options.cache:
        digests = {}
        for test in tests:
            caches[id(test)] = cache_folder(options.cache, test, test["template"], digests)
        prune_caches(options.cache, caches.values())
        for folder in caches.values():
            os.makedirs(folder, exist_ok=True)

    failed = known = passed = 0
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = [pool.submit(run_one, test, test["template"], options.out, options.timeout,
                               options.randinit_template, caches.get(id(test)))
                   for test in tests]
        for future in concurrent.futures.as_completed(futures):
            tag, ok, status, elapsed, cpu, perf, log_path, known_reason = future.result()
            cpu_total += cpu
            recorded[tag] = cpu
            for line in perf:
                print(f"  {tag}: {line}")
            if ok:
                passed += 1
                print(f"PASS  {tag} ({elapsed:.0f} s, {cpu:.0f} s CPU)")
            elif known_reason:
                known += 1
                print(f"KNOWN {tag} ({elapsed:.0f} s, {cpu:.0f} s CPU, status {status}): {known_reason}")
            else:
                failed += 1
                print(f"FAIL  {tag} ({elapsed:.0f} s, {cpu:.0f} s CPU, status {status}): {log_path}")
            sys.stdout.flush()
    os.makedirs(options.out, exist_ok=True)
    with open(times_path, "w") as handle:
        for tag in sorted(recorded):
            handle.write(f"{tag} {recorded[tag]:.1f}\n")
    if known:
        print(f"{known} known issues failed as listed")
    print(f"{passed} passed, {failed} failed, wall time {time.time() - start:.0f} s, "
          f"CPU time of the tests {cpu_total:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
