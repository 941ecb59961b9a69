#!/usr/bin/env python3
"""RTL coverage run"""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build")))
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclude*.txt")
OUT = os.path.join(BUILD, "coverage")
UNHIT = os.path.join(ROOT, "dv", "coverage", "unhit.txt")
KNOWN = os.path.join(ROOT, "doc", "known_issues.rst")
GOAL = 90.0


def rtl_files():
    # List the design files in build order
    names = []
    with open(os.path.join(ROOT, "rtl", "plk.f"), encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("//"):
                names.append(os.path.join("rtl", line))
    return names


def structural(source):
    # A file with no process and no ?: (plk_top) gives no line or branch point
    with open(os.path.join(ROOT, source), encoding="utf-8") as handle:
        text = handle.read()
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", text, flags=re.S)
    return not re.search(r"\balways|\binitial\b|\?", text)


def only_in_top(source):
    # A module that only plk_top instantiates runs in the top-level tests alone
    module = os.path.splitext(os.path.basename(source))[0]
    users = []
    for other in rtl_files():
        with open(os.path.join(ROOT, other), encoding="utf-8") as handle:
            if re.search(rf"^\s*{module}\b", handle.read(), flags=re.M) and other != source:
                users.append(os.path.basename(other))
    return users == ["plk_top.v"]


def reasoned_entries(path):
    # Yield each entry line of a list file with the comment above its group as the reason
    reason = []
    grouped = False
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#"):
                reason = [] if grouped else reason
                grouped = False
                reason.append(line[1:].strip())
            elif not line.strip():
                reason, grouped = [], False
            else:
                yield line, " ".join(reason)
                grouped = True


def read_exclusions():
    # Each entry is "file: text" naming the first line of the item, and the comment
    # above a group of entries gives their reason
    entries = []
    problems = []
    for path in sorted(glob.glob(EXCLUSIONS)):
        for line, reason in reasoned_entries(path):
            source, _, text = line.partition(":")
            entries.append((source.strip(), text.strip(), reason))

    # Find each text on exactly one line, because line numbers move with RTL edits
    excluded = {}
    for source, text, reason in entries:
        if not reason:
            problems.append(f"exclusion in {source} gives no reason: {text}")
            continue
        path = os.path.join(ROOT, source)
        if source not in rtl_files() or not os.path.exists(path):
            problems.append(f"exclusion names a file outside rtl/plk.f: {source}")
            continue
        with open(path, encoding="utf-8") as handle:
            numbers = [index + 1 for index, line in enumerate(handle) if line.strip() == text]
        if len(numbers) != 1:
            problems.append(f"exclusion text is on {len(numbers)} lines of {source}: {text}")
            continue
        excluded[(source, numbers[0])] = reason
    return excluded, problems


def read_unhit():
    # Cover points that no test reaches, each "checker: point" after a comment with the reason
    entries = {}
    problems = []
    if not os.path.exists(UNHIT):
        return entries, problems
    for line, reason in reasoned_entries(UNHIT):
        checker, _, name = line.partition(":")
        if not reason:
            problems.append(f"unhit cover point {line.strip()} gives no reason")
        entries[(checker.strip(), name.strip())] = reason
    return entries, problems


def known_failures():
    # Tests listed as failing in the known issues, whose scenarios may stop before writing data
    names = set()
    if os.path.exists(KNOWN):
        with open(KNOWN, encoding="utf-8") as handle:
            for line in handle:
                match = re.match(r"^\s*\*\s+Test ``test-([\w.-]+)``", line)
                if match:
                    names.add(match.group(1))
    return names


def test_data(tests):
    # Each test writes its data below the build folder named after it
    found = {}
    for name in tests:
        pattern = os.path.join(BUILD, name, "**", "coverage.dat")
        found[name] = sorted(glob.glob(pattern, recursive=True))
    return found


def all_data():
    # Take every data file of the last make test, including the runs that a test starts in
    # a shared build folder (the 16-channel acquisition review scene), but no mutant run
    skip = (os.path.join(BUILD, "mutants") + os.sep, OUT + os.sep)
    return sorted(path for path in glob.glob(os.path.join(BUILD, "**", "coverage.dat"), recursive=True)
                  if not path.startswith(skip))


def merge(files, out_dir):
    # Merge, export and annotate with verilator_coverage
    merged = os.path.join(out_dir, "merged.dat")
    info = os.path.join(out_dir, "coverage.info")
    annotated = os.path.join(out_dir, "annotated")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
        check=True,
        stdout=subprocess.DEVNULL,
    )
    return merged, info, annotated


def relative(path):
    path = os.path.normpath(path)
    if os.path.isabs(path):
        return os.path.relpath(path, ROOT)
    return path


def source_lines(ranges):
    # Expand a point's line list such as "4-5,11"
    numbers = []
    for item in ranges.split(","):
        if not item:
            continue
        first, _, last = item.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


def read_points(path):
    # Sum each coverage point over instances and builds
    points = collections.OrderedDict()
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            body, count = text.rstrip().rsplit("' ", 1)
            fields = {}
            for item in body[3:].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            key = (
                relative(fields.get("f", "?")),
                int(fields.get("l", 0)),
                int(fields.get("n", 0)),
                fields.get("t", "?"),
                fields.get("o", "?"),
            )
            lines = source_lines(fields.get("S", "")) or [key[1]]
            old = points.get(key, (0, lines))
            points[key] = (old[0] + int(count), lines)
    return points


def split_points(points, excluded):
    # Count lines from the points that span them, and every arm of an if, case or ?: as a
    # branch. An exclusion drops every point whose first line it names.
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    user = collections.OrderedDict()
    dropped = collections.Counter()
    reached = set()
    for (source, number, column, kind, name), (count, spans) in points.items():
        if kind == "user":
            user[(source, number, name)] = count
            continue
        if kind not in ("line", "branch"):
            continue
        if (source, spans[0]) in excluded:
            dropped[(source, spans[0])] += 1
            if count > 0:
                reached.add((source, spans[0]))
            continue
        for line in spans:
            lines[source][line] = max(lines[source].get(line, 0), count)
        if name != "block":
            branches[source][(number, column, name)] = count
    return lines, branches, user, dropped, reached


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--report-only", action="store_true", help="accepted for older command lines")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    start = time.time()
    excluded, problems = read_exclusions()
    unhit, unhit_problems = read_unhit()
    problems += unhit_problems
    for problem in problems:
        print(f"coverage: {problem}", flush=True)

    # Gather the data files of each test
    found = test_data(args.tests)
    known = known_failures()
    silent = [name for name in args.tests if not found[name] and name not in known]
    quiet_known = [name for name in args.tests if not found[name] and name in known]
    files = all_data()
    for name in args.tests:
        print(f"coverage: test-{name} wrote {len(found[name])} data files", flush=True)
    if not files:
        print(f"coverage: no data in {BUILD}, run make test first")
        print("0 passed, 1 failed")
        return 1

    print(f"coverage: merging {len(files)} data files", flush=True)
    os.makedirs(OUT, exist_ok=True)
    merged, _, annotated = merge(files, OUT)
    lines, branches, points, dropped, reached = split_points(read_points(merged), excluded)

    # Per-module table over rtl/ only
    rows = []
    missing = []
    wiring = []
    totals = [0, 0, 0, 0]
    top_only = []
    for source in rtl_files():
        if source not in lines:
            if structural(source):
                wiring.append(source)
            elif only_in_top(source):
                top_only.append(source)
            else:
                missing.append(source)
            continue
        line_hit = sum(1 for count in lines[source].values() if count > 0)
        line_total = len(lines[source])
        branch_hit = sum(1 for count in branches[source].values() if count > 0)
        branch_total = len(branches[source])
        rows.append((source, line_hit, line_total, branch_hit, branch_total))
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            totals[index] += value

    report = []
    report.append(f"{'module':<24} {'lines':>15} {'branches':>15}")
    for source, line_hit, line_total, branch_hit, branch_total in rows:
        module = os.path.splitext(os.path.basename(source))[0]
        report.append(
            f"{module:<24} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
            f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%"
        )
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    report.append(
        f"{'total':<24} {totals[0]:>5}/{totals[1]:<5} {line_pct:5.1f}%"
        f" {totals[2]:>5}/{totals[3]:<5} {branch_pct:5.1f}%"
    )
    for source in wiring:
        report.append(f"no points: {source} (instances and wires only)")
    for source in top_only:
        report.append(f"not measured: {source} (instantiated only in plk_top, whose tests build without coverage)")
    for source in missing:
        report.append(f"no data: {source}")

    # Exclusions that matched no point are reported, because the item may have changed
    # Only a file with data can show that an exclusion no longer matches
    unused = sorted(key for key in excluded if key not in dropped and key[0] in lines)
    report.append(f"exclusions: {len(excluded) - len(unused)} applied, {len(unused)} matched no point,"
                  f" {len(reached)} were hit")
    for source, count in sorted(collections.Counter(source for source, _ in excluded).items()):
        report.append(f"  {source}: {count} items")
    for source, number in unused:
        report.append(f"  UNUSED {source}:{number}")
    # A table reads its random power-up index once before reset, so a hit is listed for review
    for source, number in sorted(reached):
        report.append(f"  HIT    {source}:{number}")

    # Lines not hit, by file
    for source in rtl_files():
        cold = sorted(line for line, count in lines.get(source, {}).items() if count == 0)
        if cold:
            report.append(f"not hit: {source} lines {compact(cold)}")
        arms = sorted((number, name) for (number, _, name), count in branches.get(source, {}).items()
                      if count == 0)
        if arms:
            report.append(f"not hit: {source} branches " + " ".join(f"{n}:{k}" for n, k in arms))

    # Cover properties of the bound checkers
    # Cover properties of the bound checkers, with the points listed as unreachable apart
    totals_by_point = {}
    for (source, number, name), count in points.items():
        key = (os.path.splitext(os.path.basename(source))[0], name)
        totals_by_point[key] = totals_by_point.get(key, 0) + count
    hit_points = [key for key, count in totals_by_point.items() if count > 0]
    listed = [key for key, count in totals_by_point.items() if count == 0 and key in unhit]
    missed = [key for key, count in totals_by_point.items() if count == 0 and key not in unhit]
    measured = {checker for checker, _ in totals_by_point}
    stale = sorted(key for key in unhit if totals_by_point.get(key, 0) > 0
                   or (key[0] in measured and key not in totals_by_point))
    unmeasured = sorted(key for key in unhit if key[0] not in measured)
    report.append(f"cover points: {len(hit_points)} hit, {len(listed)} not hit and listed,"
                  f" {len(missed)} missed")
    for key, count in sorted(totals_by_point.items()):
        state = "hit " if count > 0 else ("LIST" if key in unhit else "MISS")
        report.append(f"  {state} {count:>9}  {key[0]} {key[1]}")
    for key in listed:
        report.append(f"  listed {key[0]} {key[1]}: {unhit[key]}")
    for key in stale:
        report.append(f"  STALE  {key[0]} {key[1]} is listed in dv/coverage/unhit.txt but "
                      + ("was hit" if key in totals_by_point else "does not exist"))
    for key in unmeasured:
        report.append(f"  listed {key[0]} {key[1]}: not measured, no test of make coverage binds {key[0]}")
    for name in quiet_known:
        report.append(f"no data: test-{name}, listed as failing in doc/known_issues.rst")

    text = "\n".join(report) + "\n"
    print(text, end="")
    with open(os.path.join(OUT, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    print(f"coverage: annotated sources in {annotated}")

    # Judge the run
    if silent:
        problems.append("no data from " + " ".join("test-" + name for name in silent))
    if missing:
        problems.append(f"{len(missing)} design files have no data")
    if unused:
        problems.append(f"{len(unused)} exclusions matched no coverage point")
    if missed:
        problems.append(f"{len(missed)} cover points were not hit and are not listed")
    if stale:
        problems.append(f"{len(stale)} entries of dv/coverage/unhit.txt do not match an unhit point")
    if line_pct < GOAL or branch_pct < GOAL:
        problems.append(f"line {line_pct:.1f}% or branch {branch_pct:.1f}% is under {GOAL:.0f}%")
    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: {time.time() - start:.0f} s wall time")
    print(f"{0 if problems else 1} passed, {1 if problems else 0} failed")
    return 1 if problems else 0


def compact(numbers):
    # Write 3 4 5 9 as 3-5 9
    parts = []
    first = last = numbers[0]
    for number in numbers[1:] + [None]:
        if number is not None and number == last + 1:
            last = number
            continue
        parts.append(f"{first}-{last}" if last > first else f"{first}")
        if number is not None:
            first = last = number
    return " ".join(parts)


if __name__ == "__main__":
    sys.exit(main())
