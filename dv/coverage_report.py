#!/usr/bin/env python3
"""Line, branch and cover point figures of the RTL, and the test plan's cover points, from merged Verilator coverage."""
import argparse
import collections
import fnmatch
import os
import re
import sys


def block_files(path):
    """RTL files of a block's file list, as paths from the repository root."""
    base = os.path.dirname(path)
    files = set()
    with open(path) as handle:
        for raw in handle:
            word = raw.split("#", 1)[0].strip()
            if word and not word.startswith(("-", "+")):
                files.add(os.path.normpath(os.path.join(base, word)))
    if not files:
        sys.exit(f"{path}: no files")
    return files


def read_points(path):
    points = []
    with open(path, "rb") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.decode("utf-8", "replace").rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                sys.exit(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            fields["count"] = int(match.group(2))
            name = fields.get("f", "")
            fields["f"] = os.path.normpath(os.path.relpath(name) if os.path.isabs(name) else name)
            points.append(fields)
    return points


WAIVER = re.compile(r"^(?:(?P<block>[a-z_]+)@)?(?P<files>[^\s:]+)"
                    r"(?::(?P<first>\d+|\{[^}]*\})(?:-(?P<last>\d+|\{[^}]*\}|\$))?)?"
                    r"\s+(?P<reason>\S.*)$")


def read_waivers(path):
    waivers = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = WAIVER.match(line)
            if not match:
                sys.exit(f"{path}:{number}: a waiver is [BLOCK@]FILES[:FIRST[-LAST]] REASON")
            waiver = match.groupdict()
            waiver.update(where=f"{path}:{number}", hits=0, bounds={})
            waivers.append(waiver)
    return waivers


def anchor(text, lines, start):
    """A line number, {text} for the first line at or after start holding text, or $ for the end."""
    if text is None:
        return None
    if text == "$":
        return len(lines)
    if text.isdigit():
        return int(text)
    for index in range(max(start, 1), len(lines) + 1):
        if text[1:-1] in lines[index - 1]:
            return index
    return None


def waiver_bounds(waiver, name):
    if name not in waiver["bounds"]:
        bounds = None
        if fnmatch.fnmatchcase(name, waiver["files"]):
            with open(name, errors="replace") as handle:
                lines = handle.read().split("\n")
            first = anchor(waiver["first"], lines, 1) if waiver["first"] else 1
            last = anchor(waiver["last"], lines, first or 1) if waiver["last"] else (
                first if waiver["first"] else len(lines))
            if first is not None and last is not None:
                bounds = (first, last)
        waiver["bounds"][name] = bounds
    return waiver["bounds"][name]


def waived(waivers, name, line):
    for waiver in waivers:
        bounds = waiver_bounds(waiver, name)
        if bounds and bounds[0] <= line <= bounds[1]:
            waiver["hits"] += 1
            return True
    return False


def span(point):
    lines = set()
    for part in point.get("S", point.get("l", "0")).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def ranges(numbers):
    result = []
    for number in sorted(numbers):
        if result and number == result[-1][1] + 1:
            result[-1][1] = number
        else:
            result.append([number, number])
    return result


def source_line(name, number):
    try:
        with open(name, errors="replace") as handle:
            for index, text in enumerate(handle, 1):
                if index == number:
                    return " ".join(text.split())[:70]
    except OSError:
        pass
    return "(source not readable)"


def plan_points(path, section):
    """Names of the cover points in the first column of the table in the plan's section."""
    with open(path) as handle:
        text = handle.read().split("\n")
    start = None
    for index in range(len(text) - 1):
        if text[index].strip() == section and re.match(r"^[-=~]{3,}\s*$", text[index + 1]):
            start = index + 2
            break
    if start is None:
        sys.exit(f"{path}: no {section} section")
    names = []
    row = cell = 0
    for index in range(start, len(text)):
        line = text[index]
        if index + 1 < len(text) and re.match(r"^[-=~]{3,}\s*$", text[index + 1]) and line.strip():
            break
        if re.match(r"^\s*\* - ", line):
            row += 1
            cell = 1
        elif re.match(r"^\s+- ", line) and cell:
            cell += 1
        if row > 1 and cell == 1:
            names.extend(re.findall(r"``([a-z0-9_]+)``", line))
    if not names:
        sys.exit(f"{path}: no cover point names in the table of {section}")
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"{path}: cover points named twice: {' '.join(duplicates)}")
    return names


def source_labels(path):
    with open(path) as handle:
        return re.findall(r"\b(\w+)\s*:\s*cover\s+property\b", handle.read())


def plan_report(options, users):
    """Hits of every plan point; a point missing from the sources or the data, or never hit, fails."""
    names = plan_points(options.plan, options.section)
    labels = source_labels(options.points)
    source = os.path.normpath(options.points)
    counts = collections.defaultdict(int)
    present = set()
    for (name, _, label), count in users.items():
        if name == source:
            counts[label] += count
            present.add(label)
    failed = []
    print(f"\nplan cover points ({len(names)} in {options.plan}, {options.section}, covered in {options.points})")
    for name in names:
        if name not in labels:
            status = "  NOT IN THE COVER MODULE"
        elif name not in present:
            status = "  NOT IN THE DATA"
        elif counts[name] == 0:
            status = "  NEVER HIT"
        else:
            status = ""
        print(f"  {name:34} {counts[name]:10}{status}")
        if status:
            failed.append(name)
    extra = [label for label in labels if label not in names]
    for label in extra:
        print(f"  {label:34} {counts[label]:10}  NOT IN THE PLAN")
    return failed, extra


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(options):
    points = read_points(options.data)
    waivers = [waiver for waiver in read_waivers(options.waivers) if waiver["block"] in (None, options.block)]
    rtl = block_files(options.files)

    # SOURCE VIEW: a point is hit if any instance in any run hit it
    # A line counts once it lies in the span of a line or branch point, and it
    # is hit if any of those points was hit. Branches are the points Verilator
    # types as branch: both arms of an if and of a ?: operator.
    branches = collections.defaultdict(int)
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    users = collections.defaultdict(int)
    for point in points:
        name = point["f"]
        kind = point.get("t", "")
        if kind in ("user", "covergroup"):
            label = point.get("o") if kind == "user" else point.get("h")
            users[(name, int(point.get("l", 0)), label or "")] += point["count"]
            continue
        if kind not in ("line", "branch") or name not in rtl:
            continue
        for number in span(point):
            lines[name][number] = max(lines[name][number], point["count"])
        if kind == "branch":
            key = (name, int(point["l"]), point.get("n", ""), point.get("o", ""))
            branches[key] += point["count"]

    files = sorted(set(lines) | {key[0] for key in branches})
    rows = []
    holes = []
    waived_lines = waived_branches = 0
    for name in files:
        line_hit = line_total = 0
        missed = []
        for number, count in lines[name].items():
            if waived(waivers, name, number):
                waived_lines += 1
                continue
            line_total += 1
            line_hit += count > 0
            if count == 0:
                missed.append(number)
        branch_hit = branch_total = 0
        for key, count in branches.items():
            if key[0] != name:
                continue
            if waived(waivers, name, key[1]):
                waived_branches += 1
                continue
            branch_total += 1
            branch_hit += count > 0
            if count == 0:
                missed.append(key[1])
        rows.append((name, line_hit, line_total, branch_hit, branch_total))
        for first, last in ranges(set(missed)):
            size = sum(1 for number in missed if first <= number <= last)
            holes.append((size, name, first, last))

    print(f"coverage of {options.block} ({options.files})")
    print(f"{'file':40} {'lines':>16} {'branches':>16}")
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        print(f"{name:40} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_hit = sum(row[1] for row in rows)
    line_total = sum(row[2] for row in rows)
    branch_hit = sum(row[3] for row in rows)
    branch_total = sum(row[4] for row in rows)
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'TOTAL':40} {line_hit:5}/{line_total:<5} {line_percent:5.1f}%"
          f" {branch_hit:5}/{branch_total:<5} {branch_percent:5.1f}%")
    print(f"waived: {waived_lines} lines, {waived_branches} branches")
    silent = [name for name in sorted(rtl) if name not in files]
    print(f"without line or branch points: {' '.join(silent) if silent else 'none'}")

    plan_failed, plan_extra = plan_report(options, users)
    source = os.path.normpath(options.points)
    others = {key: count for key, count in users.items() if key[0] != source}
    print("\nother cover points (cover properties and covergroup bins)")
    if not others:
        print("  none in the sources")
    for (name, number, comment), count in sorted(others.items()):
        print(f"  {name}:{number} {comment or '(unnamed)'}: {count}{'  NEVER HIT' if count == 0 else ''}")

    print("\nworst files (lines + branches missed)")
    worst = sorted(rows, key=lambda row: -((row[2] - row[1]) + (row[4] - row[3])))
    worst = [row for row in worst if row[1] < row[2] or row[3] < row[4]]
    for name, line_hit, line_total, branch_hit, branch_total in worst[:options.worst]:
        print(f"  {name}: {line_total - line_hit} lines, {branch_total - branch_hit} branches missed")
    print("\nlargest uncovered ranges")
    for size, name, first, last in sorted(holes, key=lambda hole: (-hole[0], hole[1], hole[2]))[:options.holes]:
        where = f"{first}-{last}" if last > first else f"{first}"
        print(f"  {name}:{where} ({size} missed): {source_line(name, first)}")

    failed = False
    print()
    for waiver in waivers:
        print(f"waiver {waiver['where']} {waiver['hits']}")
    if not rows:
        print("FAIL no RTL coverage points in the data")
        failed = True
    unhit_users = sum(1 for count in others.values() if count == 0)
    for label, value in (("lines", line_percent), ("branches", branch_percent)):
        if value < options.goal:
            print(f"FAIL {label} {value:.1f}% below {options.goal:.0f}%")
            failed = True
    if unhit_users:
        print(f"FAIL {unhit_users} cover points never hit")
        failed = True
    if plan_failed:
        print(f"FAIL {len(plan_failed)} plan cover points not hit: {' '.join(plan_failed)}")
        failed = True
    if plan_extra:
        print(f"FAIL cover properties of {options.points} not in the plan: {' '.join(plan_extra)}")
        failed = True
    if not failed:
        print(f"PASS coverage of {options.block}: lines {line_percent:.1f}%, branches {branch_percent:.1f}%,"
              f" {len(plan_points(options.plan, options.section))} plan cover points hit")
    return 1 if failed else 0


def stale(options):
    """A waiver that matches no point in any block's report is stale and fails."""
    hits = collections.defaultdict(int)
    for path in options.reports:
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 3 and words[0] == "waiver":
                    hits[words[1]] += int(words[2])
    failed = 0
    for waiver in read_waivers(options.waivers):
        if hits.get(waiver["where"], 0) == 0:
            print(f"FAIL stale waiver {waiver['where']}: {waiver['files']} matches no point")
            failed += 1
    return 1 if failed or not options.reports else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    summary = commands.add_parser("report", help="figures of the RTL from merged coverage data")
    summary.add_argument("data")
    summary.add_argument("--block", required=True)
    summary.add_argument("--files", required=True, help="file list of the block's RTL")
    summary.add_argument("--waivers", required=True)
    summary.add_argument("--goal", type=float, default=90.0)
    summary.add_argument("--plan", required=True, help="document with the cover point tables")
    summary.add_argument("--section", default="Cover points", help="section of the block's cover points")
    summary.add_argument("--points", required=True, help="source of the plan's cover properties")
    summary.add_argument("--worst", type=int, default=8)
    summary.add_argument("--holes", type=int, default=25)
    waivers = commands.add_parser("stale", help="waivers that match no point in any report")
    waivers.add_argument("waivers")
    waivers.add_argument("reports", nargs="*")
    options = parser.parse_args()
    return report(options) if options.command == "report" else stale(options)


if __name__ == "__main__":
    sys.exit(main())
