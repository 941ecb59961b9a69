#!/usr/bin/env python3
"""One-line RTL faults"""

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "ci", "note"]
TIMEOUT_S = 1800

# Process groups of the rows that are running, stopped with the runner
RUNNING = set()

# A failed check, assertion or watchdog in the output of a test that failed. The acquisition
# testbench names its watchdog limit at the start ("watchdog at N cycles"), which is no failure.
KILLED = re.compile(r"[1-9]\d* failed|Assertion failed|watchdog(?! at \d)|\$stop|\$fatal|FAIL")

# Failures that stop a row's test while it runs. A count of failed checks is left out, because
# the acquisition scene scripts print one for reports that do not fail the test.
STOPS = re.compile(r"Assertion failed|\$stop|\$fatal|\bFAIL\b|\bERROR\b|watchdog expired")

# Units, the test that owns each, and how many rows each draw gives it
UNITS = {
    "in": ("in", 2), "reg": ("reg", 2), "chz": ("chz", 3), "acq": ("acq-512", 3),
    "ctx": ("ctx", 3), "rot": ("rot", 2), "mf": ("rot", 2), "tim": ("rot", 3),
    "pil": ("chain", 3), "cpi": ("chain", 3), "llr": ("chain", 2), "out": ("out", 2),
}

# Fixed operator list, tried in this order on the right-hand side of a line
OPERATORS = [
    (" == ", " != "), (" != ", " == "), (" && ", " || "), (" || ", " && "),
    (" < ", " <= "), (" > ", " >= "), (" >= ", " > "), (" + ", " - "),
    (" - ", " + "), (" & ", " | "), (" | ", " & "), ("1'b1", "1'b0"),
    ("1'b0", "1'b1"), ("!", ""), ("~", ""), (">>>", ">>"),
]

CONTROL = re.compile(r"valid|ready|state|cnt|count|enable|_en\b|req|gnt|pending|tick|busy|"
                     r"full|empty|ptr|last|close|start|free|lost|abort|end|hold|sel|grant")
SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|localparam|parameter|module|end|"
                  r"begin|case|default|always|assign\s*$|initial|genvar|integer|\.|\))")


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE, encoding="utf-8") as handle:
            for line in handle.read().splitlines()[1:]:
                if line.strip():
                    row = dict(zip(FIELDS, line.split("\t")))
                    rows.append({field: row.get(field, "") for field in FIELDS})
    return rows


def write_table(rows):
    with open(TABLE, "w", encoding="utf-8") as handle:
        handle.write("\t".join(FIELDS) + "\n")
        for row in rows:
            handle.write("\t".join(row[field] for field in FIELDS) + "\n")


def mutate(text):
    # Apply the first operator that fits after the assignment
    split = max(text.find("<="), text.find("= "))
    head, tail = (text[:split + 2], text[split + 2:]) if split >= 0 else ("", text)
    for old, new in OPERATORS:
        if old in tail:
            return head + tail.replace(old, new, 1)
    return None


def candidates(unit):
    # List mutable lines of a unit, tagged control or data
    found = {"control": [], "data": []}
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not re.match(rf"plk_{unit}(_\w+)?\.v$", name):
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
            for number, text in enumerate(handle.read().splitlines(), 1):
                if SKIP.match(text) or mutate(text) is None:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                found[kind].append(f"{path}:{number}")
    return found


def shuf(items, count, seed):
    # Draw with shuf from a fixed random source
    if not items or count <= 0:
        return []
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        block = seed.encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)
    result = subprocess.run(["shuf", "-n", str(count), "--random-source", source],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    # Top each unit up to its share, so a row that left the table is replaced
    for unit, (test, share) in UNITS.items():
        if args.units and unit not in args.units.split(","):
            continue
        have = {kind: sum(1 for row in rows if row["unit"] == unit and row["kind"] == kind)
                for kind in ("control", "data")}
        want = {"control": (share + 1) // 2 - have["control"], "data": share // 2 - have["data"]}
        if want["control"] <= 0 and want["data"] <= 0:
            continue
        found = candidates(unit)
        print(f"draw: {unit}: {len(found['control'])} control and {len(found['data'])} data lines")
        for kind in ("control", "data"):
            pool = [item for item in found[kind] if tuple(item.split(":")) not in taken]
            for item in shuf(pool, want[kind], f"{args.seed}/{unit}/{kind}"):
                path, number = item.split(":")
                with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
                    old = handle.read().splitlines()[int(number) - 1]
                rows.append({"id": str(next_id), "unit": unit, "kind": kind, "file": path,
                             "line": number, "old": old.strip(), "new": mutate(old).strip(),
                             "test": test, "ci": "no", "note": ""})
                next_id += 1
    write_table(rows)
    print(f"draw: table holds {len(rows)} rows")
    return 0


def enabled_rows(everything=False, ids=""):
    # Every row runs; a waived or known row may survive, a row marked no only with --all
    rows = [row for row in read_table() if everything or row["ci"] in ("yes", "waived", "known")]
    if ids:
        rows = [row for row in rows if row["id"] in ids.split(",")]
    return rows


def run_row(row, folder=None, jobs=2):
    # Apply one fault to a copy and run its test
    folder = folder or os.path.join(os.environ.get("BUILD", os.path.join(ROOT, "build")), "mutants")
    work = os.path.join(os.path.abspath(folder), row["id"])
    log_path = os.path.join(work, "test.log")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    path = os.path.join(work, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()

    # Follow a line that moved, as long as its text is still unique
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        places = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return "line gone", None
        number = places[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")

    # A fault that the slang front end refuses does not build
    lint = subprocess.run(["slang", "-q", f"-I{work}/rtl/include", f"-I{work}/rtl/common",
                           "-F", f"{work}/rtl/plk.f", "--top", "plk_top"],
                          capture_output=True, text=True, check=False)
    if lint.returncode != 0:
        return "build error", None

    # Start from the model library of the main build, which a row cannot change
    build = os.path.join(work, "build")
    main_build = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build")))
    for shared in ("model", "acq-model"):
        if os.path.isdir(os.path.join(main_build, shared)):
            shutil.copytree(os.path.join(main_build, shared), os.path.join(build, shared),
                            ignore=shutil.ignore_patterns("*.lock"))

    # Run the row's test without coverage, with any make settings that shorten it. stdbuf
    # gives every process of the test a line-buffered output, so that a failure shows at once.
    target, *settings = row["test"].split()
    command = ["stdbuf", "-oL", "make", "--no-print-directory", "-C", ROOT, "test-" + target, f"RTL_DIR={work}/rtl",
               f"BUILD={build}", "COVERAGE=", f"JOBS={jobs}", f"TB_BUILD_JOBS={jobs}"] + settings
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
    RUNNING.add(process.pid)
    try:
        verdict = watch(process, log_path)
    finally:
        RUNNING.discard(process.pid)
    if verdict:
        return verdict, log_path
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        log_text = handle.read()
    if process.returncode == 0:
        return "survived", log_path
    return ("killed" if KILLED.search(log_text) else "build error"), log_path


def watch(process, log_path):
    # Stop the test at its first reported failure, because the rest of the run adds nothing
    start = time.time()
    seen = 0
    while process.poll() is None:
        time.sleep(2)
        with open(log_path, encoding="utf-8", errors="replace") as handle:
            handle.seek(seen)
            text = handle.read()
        if STOPS.search(text):
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "killed"
        seen = max(0, seen + len(text.encode()) - 200)
        if time.time() - start > TIMEOUT_S:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"
    return None


def stop_all():
    # End the test of every row still running
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def run(args):
    rows = enabled_rows(args.all, args.ids)
    if not rows:
        print("mutants: no rows enabled")
        print("0 passed, 1 failed")
        return 1
    killed, other, allowed = 0, 0, 0
    for row in rows:
        verdict, _ = run_row(row, jobs=args.jobs)
        note = ""
        if verdict == "killed":
            killed += 1
        elif verdict == "survived" and row["ci"] in ("waived", "known"):
            note = f"  ({row['ci']}: {row['note']})"
            allowed += 1
        else:
            other += 1
        print(f"mutant {row['id']:>3} {row['unit']:<4} {row['file']}:{row['line']} -> {verdict}{note}",
              flush=True)
    print(f"mutants: {killed} killed of {len(rows)} run, {allowed} waived or listed survivors")
    print(f"{killed + allowed} passed, {other} failed")
    return 1 if other else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run"])
    parser.add_argument("--seed", default="polokwane")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--all", action="store_true")
    parser.add_argument("--units", default="", help="draw for these units only, comma separated")
    parser.add_argument("--ids", default="", help="run these rows only, comma separated")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
