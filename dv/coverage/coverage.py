#!/usr/bin/env python3
"""RTL coverage run"""

import argparse
import collections
import glob
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build", "coverage")))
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


def clear_data():
    # Remove data left by an earlier run so that every figure comes from this one
    for path in glob.glob(os.path.join(BUILD, "**", "coverage.dat"), recursive=True):
        os.remove(path)


def drop_stale_builds():
    # Rebuild every test after the exclusions change, because they are compiled in
    exclusions = os.path.join(ROOT, "dv", "coverage", "exclude.vlt")
    stamp = os.path.join(BUILD, "exclude.stamp")
    if os.path.exists(stamp) and os.path.getmtime(stamp) >= os.path.getmtime(exclusions):
        return
    print("coverage: exclusions changed, rebuilding every test", flush=True)
    for name in os.listdir(BUILD):
        path = os.path.join(BUILD, name)
        if os.path.isdir(path) and name != "model":
            shutil.rmtree(path, ignore_errors=True)
    shutil.copyfile(exclusions, stamp)


def test_data(tests):
    # Each test writes its data below the build folder named after it
    found = {}
    for name in tests:
        pattern = os.path.join(BUILD, name, "**", "coverage.dat")
        found[name] = sorted(glob.glob(pattern, recursive=True))
    return found


def all_data():
    # Take every data file of this run, including the runs that a test starts in a
    # shared build folder (the 16-channel acquisition review scene)
    return sorted(glob.glob(os.path.join(BUILD, "**", "coverage.dat"), recursive=True))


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


def read_lines(path):
    # Take line hits per source file from the lcov export
    lines = collections.defaultdict(dict)
    source = None
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                source = relative(text[3:])
            elif text.startswith("DA:"):
                number, count = text[3:].split(",")[:2]
                key = int(number)
                lines[source][key] = max(lines[source].get(key, 0), int(count))
    return lines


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
            points[key] = points.get(key, 0) + int(count)
    return points


def split_points(points):
    # Every arm of an if, case or conditional counts as a branch
    branches = collections.defaultdict(dict)
    user = collections.OrderedDict()
    for (source, number, column, kind, name), count in points.items():
        if kind == "user":
            user[(source, number, name)] = count
        elif kind in ("line", "branch") and name != "block":
            branches[source][(number, column, name)] = count
    return branches, user


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--report-only", action="store_true")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    os.makedirs(BUILD, exist_ok=True)
    start = time.time()

    # Run the tests with coverage builds
    failed_tests = False
    if not args.report_only:
        clear_data()
        drop_stale_builds()

        print(f"coverage: running {len(args.tests)} tests into {BUILD}", flush=True)
        result = subprocess.run(
            [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--jobs", str(args.jobs)]
            + args.tests,
            check=False,
        )
        failed_tests = result.returncode != 0

    # Gather the data files of each test
    found = test_data(args.tests)
    silent = [name for name in args.tests if not found[name]]
    files = all_data()
    for name in args.tests:
        print(f"coverage: test-{name} wrote {len(found[name])} data files", flush=True)
    if not files:
        print("coverage: no data written")
        return 1

    print(f"coverage: merging {len(files)} data files", flush=True)
    merged, info, annotated = merge(files, BUILD)
    lines = read_lines(info)
    branches, points = split_points(read_points(merged))

    # Per-module table over rtl/ only
    rows = []
    missing = []
    totals = [0, 0, 0, 0]
    for source in rtl_files():
        if source not in lines:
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
    for source in missing:
        report.append(f"no data: {source}")

    # Cover properties of the bound checkers
    hit_points = [key for key, count in points.items() if count > 0]
    report.append(f"cover points: {len(hit_points)} hit, {len(points) - len(hit_points)} missed")
    for (source, number, name), count in points.items():
        state = "hit " if count > 0 else "MISS"
        report.append(f"  {state} {count:>9}  {os.path.basename(source)}:{number} {name}")

    text = "\n".join(report) + "\n"
    print(text, end="")
    with open(os.path.join(BUILD, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    print(f"coverage: annotated sources in {annotated}")

    # Judge the run
    problems = []
    if failed_tests:
        problems.append("a test failed")
    if silent:
        problems.append("no data from " + " ".join("test-" + name for name in silent))
    if missing:
        problems.append(f"{len(missing)} design files have no data")
    if line_pct < GOAL or branch_pct < GOAL:
        problems.append(f"line {line_pct:.1f}% or branch {branch_pct:.1f}% is under {GOAL:.0f}%")
    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: {time.time() - start:.0f} s wall time")
    print(f"{0 if problems else 1} passed, {1 if problems else 0} failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
