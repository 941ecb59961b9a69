#!/usr/bin/env python3
"""Check, test and mutant runner"""

import argparse
import importlib.util
import os
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN = os.path.join(ROOT, "doc", "known_issues.rst")
TIMES = os.path.join(ROOT, "dv", "run_times.tsv")

# Jobs that start several processes of their own, with the make variable that sets their number
WIDE = {"test-formal": "FORMAL_JOBS", "test-pymodel": "PYMODEL_WORKERS"}
DEFAULT_SECONDS = 120.0


def known_failures():
    # Read the tests listed as known failures, each with the messages of its failing checks
    listed = {}
    if not os.path.exists(KNOWN):
        return listed
    name = None
    with open(KNOWN, encoding="utf-8") as handle:
        for line in handle:
            entry = re.match(r"^\s*\*\s+Test ``test-([\w.-]+)``", line)
            check = re.match(r"^\s+[-*]\s+``(.+)``\s*$", line)
            if entry:
                name = entry.group(1)
                listed[name] = []
            elif name and check:
                listed[name].append(check.group(1))
            elif line.strip() and not line[0].isspace():
                name = None
    return listed


def unlisted_failures(path, checks):
    # Failures in a listed test's log that its entry does not name, none when every one is named.
    # A failed check prints "FAIL  message" indented, and a failed top-level scenario prints
    # "FAIL  name" at the line start, then its failed checks and its closing count.
    if not path or not os.path.exists(path):
        return ["no log"]
    messages, scenarios, scenario = [], [], None
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            line = line.rstrip()
            if re.match(r"^(PASS|FAIL)  \S+", line):
                scenario = [line.split()[1], 0, None] if line.startswith("FAIL") else None
                if scenario:
                    scenarios.append(scenario)
                continue
            check = re.match(r"^\s+FAIL\s+(.*\S)", line)
            count = re.match(r"^\d+ passed, (\d+) failed$", line)
            if check:
                messages.append(check.group(1))
                if scenario:
                    scenario[1] += 1
            elif count and scenario and scenario[2] is None:
                scenario[2] = int(count.group(1))
    problems = [message for message in messages if not any(message.startswith(key) for key in checks)]
    if not messages:
        problems.append("no failed check reported (crash, time-out, watchdog or assertion)")
    for name, shown, total in scenarios:
        if not shown:
            problems.append(f"scenario {name} failed with no failed check reported")
        elif shown != total:
            problems.append(f"scenario {name} counts {total} failed checks but shows {shown}")
    return problems


def build_folder():
    return os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build")))


def read_times(paths):
    # Wall time, process count and CPU time of each job, a later file overriding an earlier one
    times = {}
    for path in paths:
        if not os.path.exists(path):
            continue
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 2 and not line.startswith("#"):
                    seconds = float(fields[1])
                    processes = int(fields[2]) if len(fields) > 2 else None
                    cpu = float(fields[3]) if len(fields) > 3 else None
                    old = times.get(fields[0], (seconds, processes, cpu))
                    times[fields[0]] = (seconds, processes if processes is not None else old[1],
                                        cpu if cpu is not None else old[2])
    return times


def write_times(path, jobs):
    # Keep this run's wall times for the next run's order
    with open(path, "w", encoding="utf-8") as handle:
        for job in sorted(jobs, key=lambda item: item.name):
            if job.seconds is not None and job.status in ("PASS", "FAIL"):
                cpu = f"\t{job.cpu:.0f}" if job.cpu is not None else ""
                handle.write(f"{job.name}\t{job.seconds:.0f}\t{job.processes}{cpu}\n")


def prerequisites(tests, env):
    # Read each test target's prerequisites from make's database
    result = subprocess.run(["make", "-pq", "--no-print-directory", "-C", ROOT, "list-tests"],
                            capture_output=True, text=True, stdin=subprocess.DEVNULL, env=env,
                            check=False)
    found = {}
    for line in result.stdout.splitlines():
        match = re.match(r"^test-([\w.-]+):(?![:=])(.*)$", line)
        # Skip target-specific variables, which the database prints as "target: NAME = value"
        if match and re.match(r"^\s*(export\s+|override\s+)?[\w.-]+\s*[:+?!]?=", match.group(2)):
            continue
        if match and match.group(1) in tests and match.group(1) not in found:
            found[match.group(1)] = [item for item in match.group(2).split() if item != "|"]
    return found


def scenario_count(target, needs, env):
    # Count the top-level scenarios that a test starts at once, from its recipe alone
    result = subprocess.run(["make", "-n", "--no-print-directory", "-C", ROOT, target]
                            + [f"--old-file={item}" for item in needs],
                            capture_output=True, text=True, stdin=subprocess.DEVNULL, env=env,
                            check=False)
    text = result.stdout.replace("\\\n", " ")
    counts = [len(re.findall(r"\s\w+:\w+:\d+:\d+", part)) for part in text.split("plk_tb_run.sh")[1:]]
    return max(counts or [1])


class Job:
    def __init__(self, name, kind, processes, seconds, deps=(), command=None, action=None):
        self.name = name
        self.kind = kind
        self.processes = processes
        self.expected = seconds
        self.deps = set(deps)
        self.command = command
        self.action = action
        self.status = None
        self.seconds = None
        self.detail = ""
        self.cpu = None
        self.slots = 1
        self.log = None
        self.priority = 0.0


class Pool:
    def __init__(self, jobs, slots, log_dir, env):
        self.jobs = {job.name: job for job in jobs}
        self.slots = slots
        self.log_dir = log_dir
        self.env = env
        self.lock = threading.Condition()
        self.free = slots
        self.done = []
        self.rank()

    def rank(self):
        # Rank each job by the longest chain of expected time that starts with it
        users = {name: [] for name in self.jobs}
        for job in self.jobs.values():
            for dep in job.deps:
                users[dep].append(job)
        memo = {}

        def chain(job):
            if job.name not in memo:
                memo[job.name] = job.expected + max([chain(user) for user in users[job.name]] or [0.0])
            return memo[job.name]

        for job in self.jobs.values():
            job.priority = chain(job)

    def width(self, job):
        return max(1, min(job.processes, self.slots))

    def run_job(self, job):
        # Run one job and hand its slots back
        start = time.time()
        job.log = os.path.join(self.log_dir, job.name.replace("/", "_") + ".log")
        try:
            if job.action:
                job.status, job.detail = job.action(job, job.slots)
            else:
                # Wait with wait4 to keep the CPU time of the job's whole process tree
                with open(job.log, "w", encoding="utf-8") as log:
                    process = subprocess.Popen(job.command(job.slots), stdout=log,
                                               stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                               env=self.env)
                    _, status, usage = os.wait4(process.pid, 0)
                    process.returncode = os.waitstatus_to_exitcode(status)
                job.cpu = usage.ru_utime + usage.ru_stime
                job.status = "PASS" if process.returncode == 0 else "FAIL"
        except Exception as error:  # a crash of the runner itself is a failure
            job.status, job.detail = "FAIL", f"runner error: {error}"
        job.seconds = time.time() - start
        with self.lock:
            self.free += job.slots
            self.done.append(job)
            self.lock.notify_all()

    def skip(self, job, reason):
        job.status, job.detail, job.seconds = "SKIP", reason, 0.0
        self.done.append(job)

    def run(self, report):
        pending = dict(self.jobs)
        finished = {}
        with self.lock:
            while pending or len(finished) < len(self.jobs):
                # Report what finished
                while self.done:
                    job = self.done.pop(0)
                    finished[job.name] = job
                    report(job)

                # A test whose build failed does not start, the coverage merge reports what there is
                for job in list(pending.values()):
                    failed = [dep for dep in job.deps if job.kind != "coverage"
                              if dep in finished and finished[dep].status != "PASS"
                              and self.jobs[dep].kind == "build"]
                    if failed:
                        del pending[job.name]
                        self.skip(job, "needs " + " ".join(failed))
                if self.done:
                    continue

                # Start ready jobs in order of rank while slots are free
                ready = sorted((job for job in pending.values() if job.deps <= set(finished)),
                               key=lambda item: -item.priority)
                # A job wider than the free slots starts on those it finds, so that no slot idles
                for index, job in enumerate(ready):
                    if self.free == 0:
                        break
                    width = self.width(job)

                    # Verilator elaborates in one process before the parallel compile, so a build
                    # takes one slot while other ready jobs wait for the rest
                    if job.kind == "build" and len(ready) - index - 1 >= 1:
                        width = 1
                    job.slots = min(width, self.free)
                    self.free -= job.slots
                    del pending[job.name]
                    threading.Thread(target=self.run_job, args=(job,), daemon=True).start()
                if len(finished) < len(self.jobs):
                    self.lock.wait(timeout=30)
        return finished


def tail(path, lines=25):
    if not path or not os.path.exists(path):
        return ""
    with open(path, encoding="utf-8", errors="replace") as handle:
        return "".join(handle.readlines()[-lines:])


def clear_coverage(build):
    # Remove data of earlier runs so that the merge sees this run only
    for folder, _, files in os.walk(build):
        if os.path.join(build, "mutants") in folder:
            continue
        if "coverage.dat" in files:
            os.remove(os.path.join(folder, "coverage.dat"))


def load_mutants():
    spec = importlib.util.spec_from_file_location("mutants", os.path.join(ROOT, "dv", "mutants", "mutants.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def make_command(targets):
    # Give the job's own width to the builds and process pools that it starts
    def command(width):
        return (["make", "--no-print-directory", "-C", ROOT] + targets
                + [f"JOBS={width}", f"TB_BUILD_JOBS={width}"]
                + [f"{WIDE[target]}={width}" for target in targets if target in WIDE])
    return command


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--checks", default="", help="make targets to run as checks, such as lint-default")
    parser.add_argument("--mutants", action="store_true", help="run the rows of dv/mutants/table.tsv")
    parser.add_argument("--mutant-ids", default="", help="run these rows only, comma separated")
    parser.add_argument("--coverage", default=None, help="merge the coverage of these tests at the end")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    build = build_folder()
    log_dir = os.path.join(build, "logs")
    os.makedirs(log_dir, exist_ok=True)
    env = dict(os.environ, BUILD=build)
    times = read_times([TIMES, os.path.join(log_dir, "times.tsv")])
    known = known_failures()
    start = time.time()

    # Expect a job with a known CPU time to take it spread over the slots it can use, because
    # its wall time came from a run with another number of slots or another load
    def expected(name, processes=1):
        seconds, counted, cpu = times.get(name, (DEFAULT_SECONDS, None, None))
        counted = counted or processes
        if cpu is not None:
            seconds = cpu / max(1, min(counted, args.jobs))
        return seconds, counted

    # Build the shared model library once, because parallel tests would race on it
    prepare = subprocess.run(["make", "--no-print-directory", "-C", ROOT, "model"], capture_output=True,
                             text=True, stdin=subprocess.DEVNULL, env=env, check=False)
    if prepare.returncode != 0:
        print(prepare.stdout[-3000:] + prepare.stderr[-3000:])
        print("reference model library did not build")
        print("0 passed, 1 failed")
        return 1

    jobs = []

    # Checks such as lint and elaboration
    for target in args.checks.split():
        seconds, processes = expected(target)
        jobs.append(Job(target, "check", processes, seconds, command=make_command([target])))

    # Builds that several tests share run once, ahead of their tests
    if args.tests:
        clear_coverage(build)
        needs = prerequisites(set(args.tests), env)
        users = {}
        for name in args.tests:
            for item in needs.get(name, []):
                users.setdefault(item, []).append(name)
        shared = {item: ("build-" + os.path.relpath(item, build)) if os.path.isabs(item) else item
                  for item, names in users.items() if len(names) > 1}
        for item, job_name in shared.items():
            seconds, processes = expected(job_name, 4)
            jobs.append(Job(job_name, "build", processes, seconds, command=make_command([item])))

        # Each test builds what it alone needs, then runs
        for name in args.tests:
            target = "test-" + name
            own = [item for item in needs.get(name, []) if item not in shared]
            deps = [shared[item] for item in needs.get(name, []) if item in shared]
            if own:
                seconds, processes = expected("build-" + name, 4)
                jobs.append(Job("build-" + name, "build", processes, seconds,
                                command=make_command(own)))
                deps.append("build-" + name)
            # A test with no prerequisites builds inside its own recipe, two builds at once
            if target in WIDE:
                default_processes = 4
            elif name.startswith("tb-"):
                default_processes = scenario_count(target, needs.get(name, []), env)
            else:
                default_processes = 1 if needs.get(name) else 2
            seconds, processes = expected(target, default_processes)
            jobs.append(Job(target, "test", processes, seconds, deps, command=make_command([target])))

    # Mutant rows, each applied to its own copy of rtl/
    mutants = None
    if args.mutants:
        mutants = load_mutants()
        rows = mutants.enabled_rows(ids=args.mutant_ids)

        # Stop the rows' tests, which run in sessions of their own, with the runner
        def stop(signum, _frame):
            mutants.stop_all()
            sys.exit(128 + signum)
        signal.signal(signal.SIGTERM, stop)
        signal.signal(signal.SIGINT, stop)
        for row in rows:
            name = f"mutant-{row['id']}"
            seconds, processes = expected(name, 2)

            def action(job, width, row=row):
                verdict, log = mutants.run_row(row, os.path.join(build, "mutants"), width)
                job.log = log
                job.row = row
                return ("PASS" if verdict == "killed" else "FAIL"), verdict
            jobs.append(Job(name, "mutant", processes, seconds, action=action))

    # Coverage merge after the tests that it takes
    if args.coverage is not None:
        tests = [name for name in args.coverage.split() if name in args.tests]
        script = os.path.join(ROOT, "dv", "coverage", "coverage.py")
        seconds, processes = expected("coverage")
        jobs.append(Job("coverage", "coverage", processes, seconds,
                        deps=[job.name for job in jobs if job.kind == "test" and job.name[5:] in tests],
                        command=lambda width: [sys.executable, script, "--report-only"] + tests))

    if not jobs:
        print("nothing to run")
        print("0 passed, 1 failed")
        return 1

    counts = {kind: sum(1 for job in jobs if job.kind == kind) for kind in
              ("check", "build", "test", "mutant", "coverage")}
    print(f"running {counts['check']} checks, {counts['build']} builds, {counts['test']} tests, "
          f"{counts['mutant']} mutants and {counts['coverage']} coverage merge on {args.jobs} job slots",
          flush=True)

    passed, failed, expected_fail, waived = [], [], [], []

    def report(job):
        clock = f"{job.seconds:.0f} s" + (f", cpu {job.cpu:.0f} s" if job.cpu is not None else "")
        short = job.name[5:] if job.kind == "test" else None
        if job.kind == "mutant":
            row = job.row if hasattr(job, "row") else {}
            line = f"mutant {row.get('id', '?'):>3} {row.get('unit', ''):<4} {row.get('file', '')}:" \
                   f"{row.get('line', '')} test-{row.get('test', '')} -> {job.detail}  {clock}"
            if job.status == "PASS":
                passed.append(job.name)
            elif row.get("ci") in ("waived", "known") and job.detail == "survived":
                line += f"  ({row['ci']}: {row.get('note', '')})"
                waived.append(job.name)
            else:
                failed.append(job.name)
            print(line, flush=True)
            if job.name in failed and job.detail not in ("survived", "line gone"):
                print(tail(job.log), flush=True)
            return
        if job.status == "PASS":
            note = " (listed as a known issue, now passes)" if short in known else ""
            print(f"PASS  {job.name}  {clock}{note}", flush=True)
            passed.append(job.name)
        elif short in known:
            # A listed test fails as listed only on the checks that its entry names
            unlisted = unlisted_failures(job.log, known[short])
            if not unlisted:
                print(f"FAIL  {job.name}  {clock}  known issue, every failed check listed in "
                      f"doc/known_issues.rst", flush=True)
                expected_fail.append(job.name)
                return
            print(f"FAIL  {job.name}  {clock}  listed in doc/known_issues.rst, but not for: "
                  + " | ".join(unlisted) + (f" ({job.detail})" if job.detail else ""), flush=True)
            print(tail(job.log), flush=True)
            failed.append(job.name)
        else:
            print(f"{job.status}  {job.name}  {clock}  {job.detail or 'log ' + str(job.log)}", flush=True)
            print(tail(job.log), flush=True)
            failed.append(job.name)

    finished = Pool(jobs, max(1, args.jobs), log_dir, env).run(report)
    write_times(os.path.join(log_dir, "times.tsv"), finished.values())

    # Known failures and waived mutants are counted apart so that they do not fail the run
    if expected_fail:
        print(f"known issues: {len(expected_fail)} tests listed in doc/known_issues.rst failed as listed: "
              + " ".join(sorted(expected_fail)))
    if waived:
        print(f"mutants: {len(waived)} waived or listed rows survived: " + " ".join(sorted(waived)))
    cpu = sum(job.cpu for job in finished.values() if job.cpu is not None)
    print(f"wall time {time.time() - start:.0f} s on {args.jobs} job slots, {cpu:.0f} s of CPU in the jobs"
          " other than mutant rows")
    print(f"{len(passed)} passed, {len(failed)} failed")
    if failed:
        print("unexpected failures: " + " ".join(sorted(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
