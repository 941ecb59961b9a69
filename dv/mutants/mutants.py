#!/usr/bin/env python3
"""One-line RTL faults

draw: picks lines with shuf across the units and a fault for each from the
fixed operator list, and appends the rows to table.tsv. Rows already in the
table are kept.
run: applies each enabled row to a copy of rtl/ and runs the row's test
against it. These are deliberate test bugs; the product RTL is never changed.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "ci", "note"]
TIMEOUT_S = 900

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


def run_row(row):
    # Apply one fault to a copy and run its test
    work = os.path.join(ROOT, "build", "mutants", row["id"])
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
            return row, "line gone"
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
        return row, "build error"

    log_path = os.path.join(work, "test.log")
    command = ["make", "--no-print-directory", "-C", ROOT, "test-" + row["test"],
               f"RTL_DIR={work}/rtl", f"BUILD={work}/build"]
    try:
        with open(log_path, "w", encoding="utf-8") as log:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=TIMEOUT_S, check=False)
    except subprocess.TimeoutExpired:
        return row, "timeout"
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        log_text = handle.read()
    if result.returncode == 0:
        return row, "survived"
    runtime = re.search(r"[1-9]\d* failed|Assertion failed|watchdog|\$stop|\$fatal|FAIL", log_text)
    return row, "killed" if runtime else "build error"


def run(args):
    # yes: must be killed; known: a listed survivor, run and reported; waived and
    # no: not run (no: the unit's own tests do not pass yet)
    rows = [row for row in read_table()
            if (args.all and row["ci"] != "waived") or row["ci"] in ("yes", "known")]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if not rows:
        print("mutants: no rows enabled")
        print("0 passed, 1 failed")
        return 1
    killed, other, known = 0, 0, 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        for row, verdict in pool.map(run_row, rows):
            note = ""
            if verdict != "killed" and row["ci"] == "known":
                note = "  (listed survivor, see doc/known_issues.rst)"
                known += 1
            elif verdict != "killed":
                other += 1
            else:
                killed += 1
            print(f"mutant {row['id']:>3} {row['unit']:<4} {row['file']}:{row['line']} -> {verdict}{note}",
                  flush=True)
    print(f"mutants: {killed} killed of {len(rows)} run, {known} listed survivors")
    print(f"{killed} passed, {other} failed")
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
