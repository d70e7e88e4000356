#!/usr/bin/env python3
"""Runs the regression list, its coverage builds and any extra tasks in one pool of cores."""
import argparse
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
SIMULATORS = ("poppy", "verilator")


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
            if fields.get("sim", "poppy") not in SIMULATORS:
                sys.exit(f"{path}:{number}: sim is poppy or verilator")
            build = fields.get("build", "both")
            for variant in ("default", "reduced"):
                if build not in ("both", variant) or variant not in builds:
                    continue
                test = dict(fields)
                test["variant"] = variant
                test["line"] = f"{path}:{number}"
                tests.append(test)
    return tests


def tag_of(test):
    return f"{test['name']}.{test['variant']}"


def block_of(test):
    """The block whose coverage a run counts for."""
    if test["top"] == "gb_tb_top" or "/gb_" in test["flist"]:
        return "group_by"
    return "hash_join"


# SIMULATOR CHOICE
# A run that starts units from random state, a throughput run and every run of
# the reduced build go to the simulator. The other functional runs go to the
# coverage build, where they count both as tests and for coverage. A sim=
# field in the list overrides this.

def choose_simulator(test, throughput, force):
    if force:
        return force
    if "sim" in test:
        return test["sim"]
    if test.get("randinit") or re.search(throughput, test["name"]) or test["variant"] == "reduced":
        return "poppy"
    return "verilator"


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


def test_defines(test):
    defines = test.get("defines", "")
    if test["variant"] == "reduced":
        defines = (defines + " -DAVH_REDUCED").strip()
    return defines


def build_words(test):
    """Words of the args field that change what is compiled (parameters), as opposed to plusargs."""
    return [word for word in shlex.split(test.get("args", "")) if not word.startswith("+")]


def plusargs(test):
    return [word for word in shlex.split(test.get("args", "")) if word.startswith("+")]


def compile_options(test):
    """Everything of a test that changes what is compiled: all but its plusargs and seed."""
    options = [os.path.abspath(test["flist"]), test["top"], test_defines(test), " ".join(build_words(test)),
               test.get("extra", "")]
    if test["sim"] == "poppy":
        options.append(test.get("randinit", ""))
    return options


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


# COMMANDS

def list_option(flist):
    """-F for a list whose paths are relative to its own folder, else -f (paths from the repository root)."""
    with open(flist) as handle:
        for raw in handle:
            word = raw.split("#", 1)[0].strip()
            if not word or word.startswith(("-", "+")):
                continue
            first = word.split()[0]
            return "-F" if os.path.exists(os.path.join(os.path.dirname(flist), first)) else "-f"
    return "-F"


def poppy_command(template, test, folder, cache, randinit_template):
    extra = test.get("extra", "")
    if test.get("randinit"):
        for module in test["randinit"].split(","):
            extra += " " + randinit_template.format(module=module, seed=test.get("seed", "1"))
        extra = extra.strip()
    return template.format(
        flist=os.path.abspath(test["flist"]),
        top=test["top"],
        seed=test.get("seed", "1"),
        defines=test_defines(test),
        args=test.get("args", ""),
        extra=extra,
        folder=os.path.abspath(folder),
        cache=os.path.abspath(cache),
    )


def verilator_build_command(template, test, folder, jobs):
    flist = os.path.abspath(test["flist"])
    return template.format(
        top=test["top"],
        flist=f"{list_option(test['flist'])} {shlex.quote(flist)}",
        defines=test_defines(test),
        params=" ".join(shlex.quote(word) for word in build_words(test)),
        extra=test.get("extra", ""),
        jobs=jobs,
        folder=os.path.abspath(folder),
    )


def verilator_run_command(template, test, binary):
    return template.format(
        binary=shlex.quote(os.path.abspath(binary)),
        seed=test.get("seed", "1"),
        args=" ".join(shlex.quote(word) for word in plusargs(test)),
    )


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
    return ("timeout" if expired.is_set() else code), usage.ru_utime + usage.ru_stime


# TASKS
# A task is a test run, a coverage build or an extra command. It takes a number
# of cores from the pool and may wait for other tasks (a run for its build).

class Task:
    def __init__(self, tag, group, cores=1, depends=()):
        self.tag = tag
        self.group = group
        self.cores = cores
        self.depends = list(depends)
        self.children = []
        self.estimate = 0.0
        self.done = False
        self.ok = False
        for parent in self.depends:
            parent.children.append(self)

    def priority(self, jobs):
        """Own time plus the longest run behind it and its share of the pool, so builds go before their runs."""
        if not self.children:
            return self.estimate
        total = sum(child.estimate for child in self.children)
        return self.estimate + max(child.estimate for child in self.children) + total / jobs


class RunTask(Task):
    def __init__(self, test, command, folder, options, build=None):
        super().__init__(tag_of(test), test["sim"], 1, [build] if build else [])
        self.test = test
        self.command = command
        self.folder = folder
        self.options = options
        self.build = build

    def execute(self):
        os.makedirs(self.folder, exist_ok=True)
        log_path = os.path.join(self.folder, "run.log")
        result_path = os.path.join(self.folder, "result")
        data_path = os.path.join(self.folder, "coverage.dat")
        for path in (result_path, data_path):
            if os.path.exists(path):
                os.remove(path)
        if self.build and not self.build.ok:
            with open(log_path, "w") as log:
                log.write(f"not run: build {self.build.tag} failed\n")
            return False, "build failed", 0.0, [], log_path
        own_cache = self.test["sim"] == "poppy" and self.options.cache is None
        command = self.command
        if own_cache:
            cache = os.path.join(self.folder, "cache")
            shutil.rmtree(cache, ignore_errors=True)
            command = command.replace("{cache}", cache)
        status, cpu = run_command(command, self.folder, log_path, self.options.timeout)
        if own_cache:
            shutil.rmtree(os.path.join(self.folder, "cache"), ignore_errors=True)
        with open(log_path, errors="replace") as log:
            text = log.read()
        expected = self.test.get("pass", self.test["name"])
        passed = status == 0 and bool(re.search(rf"^PASS {re.escape(expected)}\b", text, re.M))
        if passed and self.test["sim"] == "verilator" and not (
                os.path.exists(data_path) and os.path.getsize(data_path)):
            passed = False
            status = "no coverage data"
        with open(result_path, "w") as handle:
            handle.write(f"{'PASS' if passed else 'FAIL'} {self.test['sim']} {block_of(self.test)} "
                         f"{os.path.basename(self.build.folder) if self.build else '-'}\n")
        perf = re.findall(r"^PERF .*$", text, re.M)
        return passed, status, cpu, perf, log_path


class BuildTask(Task):
    def __init__(self, tag, command, folder, cores, timeout):
        super().__init__(tag, "build", cores)
        self.command = command
        self.folder = folder
        self.timeout = timeout
        self.reused = False

    def execute(self):
        binary = os.path.join(self.folder, "Vsim")
        stamp = os.path.join(self.folder, "built")
        if os.path.exists(stamp) and os.access(binary, os.X_OK):
            self.reused = True
            return True, 0, 0.0, [], stamp
        shutil.rmtree(self.folder, ignore_errors=True)
        os.makedirs(self.folder)
        log_path = os.path.join(self.folder, "build.log")
        status, cpu = run_command(self.command, self.folder, log_path, self.timeout)
        passed = status == 0 and os.access(binary, os.X_OK)
        if passed:
            with open(stamp, "w") as handle:
                handle.write(f"{cpu:.1f}\n")
        return passed, status, cpu, [], log_path


class CommandTask(Task):
    def __init__(self, tag, command, folder, timeout):
        super().__init__(tag, tag.split(".", 1)[0])
        self.command = command
        self.folder = folder
        self.timeout = timeout

    def execute(self):
        os.makedirs(self.folder, exist_ok=True)
        log_path = os.path.join(self.folder, self.tag + ".log")
        status, cpu = run_command(self.command, os.getcwd(), log_path, self.timeout)
        return status == 0, status, cpu, [], log_path


# POOL

class Pool:
    def __init__(self, tasks, jobs):
        self.tasks = tasks
        self.jobs = jobs
        self.free = jobs
        self.lock = threading.Condition()
        self.results = []

    def ready(self):
        return [task for task in self.tasks if not task.done and not getattr(task, "started", False)
                and all(parent.done for parent in task.depends)]

    def worker(self, task, report):
        task.start_time = time.time()
        try:
            outcome = task.execute()
        except Exception as error:  # a crash of the script's own step fails the task
            outcome = (False, f"crash: {error}", 0.0, [], "")
        with self.lock:
            task.done = True
            task.ok = outcome[0]
            self.free += min(task.cores, self.jobs)
            report(task, *outcome)
            self.lock.notify_all()

    def run(self, report):
        threads = []
        with self.lock:
            while True:
                waiting = [task for task in self.tasks if not task.done]
                if not waiting:
                    break
                started = False
                for task in sorted(self.ready(), key=lambda item: -item.priority(self.jobs)):
                    cores = min(task.cores, self.jobs)
                    if cores <= self.free:
                        task.started = True
                        self.free -= cores
                        thread = threading.Thread(target=self.worker, args=(task, report))
                        thread.start()
                        threads.append(thread)
                        started = True
                if not started or self.free == 0 or not self.ready():
                    self.lock.wait()
        for thread in threads:
            thread.join()


def read_times(path):
    seconds = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    seconds[words[0]] = float(words[1])
    return seconds


def first_rank(name, patterns):
    for index, pattern in enumerate(patterns):
        if re.search(pattern, name):
            return index
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--template", required=True, help="simulator run")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--builds", default="default,reduced")
    parser.add_argument("--only", default="")
    parser.add_argument("--sim", default="", choices=("",) + SIMULATORS,
                        help="run every selected test in this simulator")
    parser.add_argument("--select-sim", default="", choices=("",) + SIMULATORS,
                        help="run only the tests that go to this simulator")
    parser.add_argument("--missing", action="store_true",
                        help="skip coverage runs that passed on the current build")
    parser.add_argument("--manifest", default="",
                        help="file to list every selected coverage run with its block and result")
    parser.add_argument("--timeout", type=int, default=3000)
    parser.add_argument("--randinit-template", default="")
    parser.add_argument("--first", default="",
                        help="name patterns, separated by spaces, of the tests to start first when no time is recorded")
    parser.add_argument("--long", default="",
                        help="name pattern of the long tests, which run with --long-template")
    parser.add_argument("--long-template", default="")
    parser.add_argument("--throughput", default="^perf_",
                        help="name pattern of the throughput tests, which stay in the simulator")
    parser.add_argument("--cache", default=None,
                        help="folder of the shared compile caches, one per configuration; "
                             "without it every test compiles on its own")
    parser.add_argument("--vbuild-template", default="", help="coverage build")
    parser.add_argument("--vrun-template", default="", help="run of a coverage build")
    parser.add_argument("--vbuilds", default="", help="folder of the coverage builds")
    parser.add_argument("--vbuild-jobs", type=int, default=4,
                        help="make jobs of a coverage build that runs a top-level testbench")
    parser.add_argument("--vbuild-extra", action="append", default=[], metavar="PATTERN=WORDS",
                        help="words added to the coverage build of every top matching PATTERN")
    parser.add_argument("--vbuild-timeout", type=int, default=3600)
    parser.add_argument("--task", action="append", default=[], metavar="TAG=COMMAND",
                        help="an extra command for the pool, such as one formal proof")
    parser.add_argument("--task-timeout", type=int, default=3600)
    options = parser.parse_args()

    tests = parse_list(options.list, options.builds.split(","))
    if options.only:
        pattern = re.compile(options.only)
        tests = [test for test in tests if pattern.search(test["name"])]
    for test in tests:
        test["sim"] = choose_simulator(test, options.throughput, options.sim)
    if options.select_sim:
        tests = [test for test in tests if test["sim"] == options.select_sim]
    if not tests and not options.task:
        sys.exit("no test selected")
    if any(test["sim"] == "verilator" for test in tests) and not (options.vbuild_template and options.vrun_template
                                                                   and options.vbuilds):
        sys.exit("coverage build templates and folder needed for the runs that go to the coverage build")

    times_path = os.path.join(options.out, "cpu-times.txt")
    recorded = read_times(times_path)
    patterns = options.first.split()
    digests = {}
    tasks = []

    # COVERAGE BUILDS, one per configuration
    build_extra = []
    for item in options.vbuild_extra:
        pattern, _, words = item.partition("=")
        if not words:
            sys.exit(f"--vbuild-extra {item}: PATTERN=WORDS")
        build_extra.append((re.compile(pattern), words))
    builds = {}
    for test in tests:
        if test["sim"] != "verilator":
            continue
        extra = " ".join(words for pattern, words in build_extra if pattern.search(test["top"]))
        template = f"{options.vbuild_template} {extra}".strip()
        folder = cache_folder(options.vbuilds, test, template, digests)
        if folder not in builds:
            top_level = test["flist"].startswith(("dv/tb/", "dv/gb/"))
            jobs = min(options.vbuild_jobs, options.jobs) if top_level else 1
            command = verilator_build_command(template, test, folder, jobs)
            # The C++ compile uses every make job, but Verilator itself runs on
            # one thread for a long part of a top-level build, so the build
            # takes half its jobs from the pool.
            builds[folder] = BuildTask("build:" + os.path.basename(folder).rsplit("-", 1)[0], command, folder,
                                       (jobs + 1) // 2, options.vbuild_timeout)
            builds[folder].estimate = recorded.get(builds[folder].tag, 1500.0 if top_level else 60.0)
            tasks.append(builds[folder])
        test["build"] = builds[folder]
    if builds:
        prune_caches(options.vbuilds, builds.keys())

    # TEST RUNS
    caches = {}
    for index, test in enumerate(tests):
        tag = tag_of(test)
        folder = os.path.join(options.out, tag)
        if test["sim"] == "poppy":
            is_long = options.long and options.long_template and re.search(options.long, test["name"])
            template = options.long_template if is_long else options.template
            cache = None
            if options.cache is not None:
                cache = cache_folder(options.cache, test, template, digests)
                caches[cache] = True
            command = poppy_command(template, test, folder, cache or "{cache}", options.randinit_template)
            task = RunTask(test, command, folder, options)
        else:
            build = test["build"]
            binary = os.path.join(build.folder, "Vsim")
            if options.missing and not build_stale(build) and passed_on(folder, build):
                continue
            task = RunTask(test, verilator_run_command(options.vrun_template, test, binary), folder, options, build)
        rank = first_rank(test["name"], patterns)
        default = (1000.0 * (len(patterns) - rank)) if rank is not None else -index / 1000.0
        task.estimate = recorded.get(tag, default)
        tasks.append(task)
    if options.cache is not None:
        prune_caches(options.cache, caches.keys())
        for folder in caches:
            os.makedirs(folder, exist_ok=True)
    for build in builds.values():
        if not build.children:
            tasks.remove(build)

    # EXTRA COMMANDS
    for item in options.task:
        tag, _, command = item.partition("=")
        if not command:
            sys.exit(f"--task {item}: TAG=COMMAND")
        task = CommandTask(tag, command, os.path.join(options.out, "tasks"), options.task_timeout)
        task.estimate = recorded.get(tag, 300.0)
        tasks.append(task)

    start = time.time()
    counts = {"pass": 0, "fail": 0, "known": 0}
    cpu_by_group = {}

    def report(task, ok, status, cpu, perf, log_path):
        elapsed = time.time() - task.start_time
        cpu_by_group[task.group] = cpu_by_group.get(task.group, 0.0) + cpu
        if isinstance(task, BuildTask) and task.reused:
            print(f"REUSE {task.tag}: {task.folder}")
            sys.stdout.flush()
            return
        recorded[task.tag] = cpu
        for line in perf:
            print(f"  {task.tag}: {line}")
        where = f"[{task.group}]"
        known_reason = task.test.get("known", "") if isinstance(task, RunTask) else ""
        if ok:
            counts["pass"] += 1
            print(f"PASS  {task.tag} {where} ({elapsed:.0f} s, {cpu:.0f} s CPU)")
        elif known_reason:
            counts["known"] += 1
            print(f"KNOWN {task.tag} {where} ({elapsed:.0f} s, {cpu:.0f} s CPU, status {status}): {known_reason}")
        else:
            counts["fail"] += 1
            print(f"FAIL  {task.tag} {where} ({elapsed:.0f} s, {cpu:.0f} s CPU, status {status}): {log_path}")
        sys.stdout.flush()

    pool = Pool(tasks, options.jobs)
    pool.run(report)

    if options.manifest:
        os.makedirs(os.path.dirname(os.path.abspath(options.manifest)), exist_ok=True)
        with open(options.manifest, "w") as handle:
            for test in tests:
                if test["sim"] != "verilator":
                    continue
                folder = os.path.join(options.out, tag_of(test))
                result = "PASS" if passed_on(folder, test["build"]) else ("KNOWN" if test.get("known") else "FAIL")
                handle.write(f"{tag_of(test)} {block_of(test)} {result}\n")

    os.makedirs(options.out, exist_ok=True)
    with open(times_path, "w") as handle:
        for tag in sorted(recorded):
            handle.write(f"{tag} {recorded[tag]:.1f}\n")
    if counts["known"]:
        print(f"{counts['known']} known issues failed as listed")
    sims = {sim: sum(1 for test in tests if test["sim"] == sim) for sim in SIMULATORS}
    print(f"runs: {sims['poppy']} in the simulator, {sims['verilator']} in the coverage build"
          f" ({len(builds)} builds), {len(options.task)} other tasks")
    print("CPU time by kind: " + ", ".join(f"{group} {seconds:.0f} s" for group, seconds in sorted(cpu_by_group.items())))
    print(f"{counts['pass']} passed, {counts['fail']} failed, wall time {time.time() - start:.0f} s, "
          f"CPU time {sum(cpu_by_group.values()):.0f} s on {options.jobs} jobs")
    sys.exit(1 if counts["fail"] else 0)


def build_stale(build):
    return not os.path.exists(os.path.join(build.folder, "built"))


def passed_on(folder, build):
    try:
        with open(os.path.join(folder, "result")) as handle:
            words = handle.read().split()
    except OSError:
        return False
    return (len(words) == 4 and words[0] == "PASS" and words[3] == os.path.basename(build.folder)
            and os.path.exists(os.path.join(folder, "coverage.dat")))


if __name__ == "__main__":
    main()
