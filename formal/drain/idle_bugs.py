#!/usr/bin/env python3

import pathlib
import re
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent

# Deliberate test bugs: name, task file, engine file, idle term text, its
# replacement, expected result of the prove task on the copy
CASES = [
    ("build_act", "build_engine", "avh_build_engine.sv",
     "!cmp_valid_q &&\n      !act_valid_q &&", "!cmp_valid_q &&", "fail"),
    ("build_owed", "build_engine", "avh_build_engine.sv",
     "!batch_owed && ", "", "fail"),
    ("build_events", "build_engine", "avh_build_engine.sv",
     "!err_q.valid && (events_q == '0)", "!err_q.valid", "fail"),
    ("build_pending", "build_engine", "avh_build_engine.sv",
     "(pend_used == '0) && ", "", "fail"),
    ("build_read_error_late", "build_engine", "avh_build_engine.sv",
     "!wr_err_valid && !rd_err_d_q &&", "!wr_err_valid &&", "fail"),
    ("build_write_queue", "build_engine", "avh_build_engine.sv",
     "wr_empty && ", "", "pass"),
    ("build_read_address", "build_engine", "avh_build_engine.sv",
     "!arq_valid && !ar_valid_q &&", "!arq_valid &&", "pass"),
    ("build_read_error", "build_engine", "avh_build_engine.sv",
     "!batch_owed && !rd_err_q &&", "!batch_owed &&", "pass"),
    ("probe_first_stage", "probe_engine", "avh_probe_engine.sv",
     "buffer_empty && !s1_valid_q &&", "buffer_empty &&", "fail"),
    ("probe_owed", "probe_engine", "avh_probe_engine.sv",
     "!batches_owed && ", "", "fail"),
    ("probe_buffer", "probe_engine", "avh_probe_engine.sv",
     "table_idle && buffer_empty &&", "table_idle &&", "fail"),
    ("probe_output", "probe_engine", "avh_probe_engine.sv",
     "(out_count == '0) && ", "", "fail"),
    ("probe_walk", "probe_engine", "avh_probe_engine.sv",
     "!s2_valid_q && !walk_busy &&", "!s2_valid_q &&", "pass"),
    ("probe_skid", "probe_engine", "avh_probe_engine.sv",
     "!skid_valid_q && (out_count", "(out_count", "pass"),
]


# The task file with the copy in place of the engine file and every other
# path made absolute
def task_file(task, rtl_name, copy):
    lines = []
    for line in (HERE / f"{task}.sby").read_text().splitlines():
        if line == f"../../rtl/{rtl_name}":
            line = str(copy)
        elif line.startswith("../../"):
            line = str(ROOT / line[len("../../"):])
        elif re.fullmatch(r"avh_\w+\.sv", line):
            line = str(HERE / line)
        lines.append(line)
    return "\n".join(lines) + "\n"


def run(out, case):
    name, task, rtl_name, text, replacement, expected = case
    work = out / name
    work.mkdir(parents=True, exist_ok=True)
    source = (ROOT / "rtl" / rtl_name).read_text()
    if source.count(text) != 1:
        return "error", "text not found exactly once"
    copy = work / rtl_name
    copy.write_text(source.replace(text, replacement))
    (work / f"{task}.sby").write_text(task_file(task, rtl_name, copy))
    try:
        done = subprocess.run(["sby", "-f", "-d", str(work / "run"), f"{task}.sby", "prove"],
                              cwd=work, capture_output=True, text=True, timeout=900)
    except subprocess.TimeoutExpired:
        return "error", "time-out"
    (work / "log").write_text(done.stdout + done.stderr)
    status = re.findall(r"DONE \((\w+), rc=", done.stdout)
    if not status:
        return "error", "no result line"
    seen = "pass" if status[-1] == "PASS" else "fail"
    failed = sorted(set(re.findall(r"failed assertion \S+\.(\S+) at", done.stdout)))
    return seen, ", ".join(failed)


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: idle_bugs.py <output folder>")
    out = pathlib.Path(sys.argv[1]).resolve()
    wrong = 0
    for case in CASES:
        seen, detail = run(out, case)
        ok = seen == case[5]
        wrong += not ok
        print(f"{case[0]:24} expected {case[5]:4} seen {seen:5} {'ok' if ok else 'WRONG'} {detail}")
    if wrong:
        sys.exit(f"idle_bugs: {wrong} case(s) not as expected")
    print("idle_bugs: every case as expected")


if __name__ == "__main__":
    main()
