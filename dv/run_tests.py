#!/usr/bin/env python3
"""Test runner

Runs each registered test target in parallel. A failure of a test listed in
doc/known_issues.rst is reported on its own line and does not fail the run.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN = os.path.join(ROOT, "doc", "known_issues.rst")


def known_failures():
    # Read the test names listed as known failures
    names = set()
    if not os.path.exists(KNOWN):
        return names
    with open(KNOWN, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"^\s*\*\s+Test ``test-([\w.-]+)``", line)
            if match:
                names.add(match.group(1))
    return names


def run_one(name, log_dir):
    # Run one test target and keep its log
    log_path = os.path.join(log_dir, name + ".log")
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        result = subprocess.run(
            ["make", "--no-print-directory", "-C", ROOT, "test-" + name],
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            check=False,
        )
    return name, result.returncode, time.time() - start, log_path


def tail(path, lines=25):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return "".join(handle.readlines()[-lines:])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    if not args.tests:
        print("no tests registered")
        print("0 passed, 1 failed")
        return 1

    log_dir = os.path.join(os.environ.get("BUILD", os.path.join(ROOT, "build")), "logs")
    os.makedirs(log_dir, exist_ok=True)
    # Build the shared model library once, because parallel tests would race on it
    prepare = subprocess.run(["make", "--no-print-directory", "-C", ROOT, "model"],
                             capture_output=True, text=True, stdin=subprocess.DEVNULL, check=False)
    if prepare.returncode != 0:
        print(prepare.stdout[-3000:] + prepare.stderr[-3000:])
        print("reference model library did not build")
        print(f"0 passed, {len(args.tests)} failed")
        return 1

    known = known_failures()
    workers = max(1, min(len(args.tests), args.jobs // 2))

    passed, failed, expected = [], [], []
    print(f"running {len(args.tests)} tests, {workers} at a time", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(run_one, name, log_dir) for name in args.tests]
        for future in concurrent.futures.as_completed(futures):
            name, code, seconds, log_path = future.result()
            if code == 0:
                note = " (listed as a known issue, now passes)" if name in known else ""
                print(f"PASS  test-{name}  {seconds:.0f} s{note}", flush=True)
                passed.append(name)
            elif name in known:
                print(f"FAIL  test-{name}  {seconds:.0f} s  known issue, see doc/known_issues.rst", flush=True)
                expected.append(name)
            else:
                print(f"FAIL  test-{name}  {seconds:.0f} s  log {log_path}", flush=True)
                print(tail(log_path), flush=True)
                failed.append(name)

    # Known failures are counted apart so that they do not fail the run
    if expected:
        names = " ".join("test-" + n for n in sorted(expected))
        print(f"known issues: {len(expected)} tests listed in doc/known_issues.rst failed as listed: {names}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    if failed:
        print("unexpected failures: " + " ".join("test-" + n for n in sorted(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
