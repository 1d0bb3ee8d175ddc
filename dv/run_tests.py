#!/usr/bin/env python3
"""Run the tests of a test list under one simulator command and summarize them.

The simulator command is called as
    COMMAND BUILD_DIR TOP FILE_LIST SEED [PLUSARGS...]
with FILE_LIST holding absolute paths. It compiles and runs the test in BUILD_DIR
and exits non-zero on a compile error or a failed run.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

FAIL_PATTERN = re.compile(
    r"\bFAIL\b|\bError\b|\bERROR\b|%Error|\bFatal\b|\bFATAL\b|%Fatal|[Aa]ssertion failed|assertion\s+\S*\s*failed"
)


class CpuPool:
    """The CPUs of the runner's affinity set, each run given the one that the fewest runs hold.

    Runners started side by side keep pools of their own, so their runs can share CPUs.
    """

    def __init__(self):
        self.users = {cpu: 0 for cpu in sorted(os.sched_getaffinity(0))}
        self.lock = threading.Lock()

    def acquire(self):
        with self.lock:
            cpu = min(self.users, key=lambda cpu: (self.users[cpu], cpu))
            self.users[cpu] += 1
            return cpu

    def release(self, cpu):
        with self.lock:
            self.users[cpu] -= 1


# each simulator run is held to one CPU, because the simulator's helper threads doubled its
# CPU time for a tenth less wall time
CPUS = CpuPool()


class JobGate:
    """At most jobs runs at once, and at most more_jobs once the file after exists.

    CI starts its checks beside coverage on half the jobs and lets them take every job once
    coverage has written its status file. Runs start in the order they ask for a place.
    """

    def __init__(self, jobs, more_jobs=0, after=None):
        self.jobs = max(1, jobs)
        self.more_jobs = max(self.jobs, more_jobs)
        self.after = Path(after) if after else None
        self.running = 0
        self.tickets = 0
        self.serving = 0
        self.condition = threading.Condition()

    @property
    def workers(self):
        return self.more_jobs

    def limit(self):
        if self.more_jobs > self.jobs and self.after is not None and self.after.exists():
            return self.more_jobs
        return self.jobs

    def __enter__(self):
        with self.condition:
            ticket = self.tickets
            self.tickets += 1
            # the file is polled, because it is written by another process
            while ticket != self.serving or self.running >= self.limit():
                self.condition.wait(timeout=2)
            self.serving += 1
            self.running += 1
            self.condition.notify_all()

    def __exit__(self, *_):
        with self.condition:
            self.running -= 1
            self.condition.notify_all()

    def run(self, function, *arguments):
        with self:
            return function(*arguments)


def add_job_arguments(parser):
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--more-jobs", type=int, default=0, help="jobs once the file of --after exists")
    parser.add_argument("--after", help="file whose existence lets the run take --more-jobs")


def job_gate(args):
    return JobGate(args.jobs, args.more_jobs, args.after)


def require_taskset():
    if shutil.which("taskset") is None:
        sys.exit("taskset not found: it holds each simulator run to one CPU")


def pinned(command, cpu):
    return ["taskset", "--cpu-list", str(cpu)] + command if cpu is not None else command


def read_list(path, min_fields):
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) < min_fields:
            sys.exit(f"{path}:{number}: expected at least {min_fields} fields: {line}")
        rows.append(fields)
    return rows


def expand_file_list(source, root):
    """The lines of a file list with nested -f lists inlined and every path made absolute."""
    lines = []
    for line in Path(source).read_text().splitlines():
        text = line.split("//", 1)[0].strip()
        if not text or text.startswith("#"):
            continue
        words_in = text.split()
        if words_in[0] in ("-f", "-F") and len(words_in) == 2:
            lines.extend(expand_file_list(Path(root, words_in[1]), root))
            continue
        words = []
        for word in words_in:
            if word.startswith("+incdir+"):
                words.append("+incdir+" + str(Path(root, word[len("+incdir+"):]).resolve()))
            elif word.startswith(("-", "+")) or os.path.isabs(word):
                words.append(word)
            else:
                words.append(str(Path(root, word).resolve()))
        lines.append(" ".join(words))
    return lines


def resolve_file_list(source, root, destination):
    """Copy a file list with nested lists inlined and every path made absolute against root."""
    Path(destination).write_text("\n".join(expand_file_list(source, root)) + "\n")


# cycles assumed for a test without a watchdog, about the length of a short top-level test
DEFAULT_CYCLES = 300_000


def channels_of(file_list, root):
    """The channel count that a file list sets with -GNumChannels=N, 4 when it sets none."""
    path = Path(root, file_list)
    if path.is_file():
        match = re.search(r"-GNumChannels=(\d+)", path.read_text())
        if match:
            return int(match.group(1))
    return 4


def estimated_cost(test, root):
    """Watchdog cycles times channels, so that the runners can start the longest tests first."""
    _, _, file_list, _, plusargs = test
    cycles = DEFAULT_CYCLES
    for word in plusargs:
        if word.startswith("+watchdog="):
            cycles = int(word.split("=", 1)[1])
    return cycles * max(1, channels_of(file_list, root))


def longest_first(tests, root):
    return sorted(tests, key=lambda test: estimated_cost(test, root), reverse=True)


def write_results(path, results):
    """One line per test run: name and verdict, for later steps that need a passing test."""
    Path(path).write_text("".join(f"{name}\t{status}\n" for name, (status, _, _) in sorted(results.items())))


def read_results(path):
    results = {}
    if Path(path).is_file():
        for line in Path(path).read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 2:
                results[fields[0]] = fields[1]
    return results


def run_test(test, args):
    name, top, file_list, seed, plusargs = test
    build_dir = Path(args.build, name).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    log_path = build_dir / "sim.log"
    start = time.monotonic()

    source_list = Path(args.root, file_list)
    if not source_list.is_file():
        log_path.write_text(f"missing file list {file_list}\n")
        return name, "fail", "missing file list", 0.0

    resolved = build_dir / "files.f"
    resolve_file_list(source_list, args.root, resolved)
    command = shlex.split(args.sim) + [str(build_dir), top, str(resolved), seed] + plusargs
    cpu = CPUS.acquire() if getattr(args, "one_cpu", False) else None
    try:
        with open(log_path, "w") as log:
            log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
            log.flush()
            process = subprocess.Popen(
                pinned(command, cpu), stdout=log, stderr=subprocess.STDOUT, start_new_session=True
            )
            try:
                status = process.wait(timeout=args.timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return name, "fail", f"timeout after {args.timeout} s", time.monotonic() - start
    finally:
        if cpu is not None:
            CPUS.release(cpu)

    elapsed = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    pass_line = re.search(rf"(^|\s)PASS {re.escape(name)}(:|\s|$)", text, re.MULTILINE)
    fail_match = FAIL_PATTERN.search(text)
    if status != 0:
        return name, "fail", f"exit status {status}", elapsed
    if fail_match:
        return name, "fail", f"log contains '{fail_match.group(0)}'", elapsed
    if not pass_line:
        return name, "fail", f"no 'PASS {name}' line", elapsed
    return name, "pass", "", elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--sim", required=True, help="simulator command prefix")
    parser.add_argument("--build", required=True)
    parser.add_argument("--root", default=".")
    add_job_arguments(parser)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--tests", default="", help="comma-separated subset")
    parser.add_argument("--one-cpu", action="store_true", help="hold each run to one CPU")
    args = parser.parse_args()
    args.root = str(Path(args.root).resolve())
    if args.one_cpu:
        require_taskset()

    tests = []
    for fields in read_list(args.list, 4):
        tests.append((fields[0], fields[1], fields[2], fields[3], fields[4:]))
    names = [test[0] for test in tests]
    if len(set(names)) != len(names):
        sys.exit("duplicate test names in " + args.list)

    known = {}
    if Path(args.known).is_file():
        for fields in read_list(args.known, 2):
            known[fields[0]] = " ".join(fields[1:])

    if args.tests:
        wanted = [word for word in args.tests.split(",") if word]
        unknown = [word for word in wanted if word not in names]
        if unknown:
            sys.exit("not in the test list: " + ", ".join(unknown))
        tests = [test for test in tests if test[0] in wanted]
    if not tests:
        sys.exit("no tests to run")

    results = {}
    results_path = Path(args.build, "results.tsv")
    Path(args.build).mkdir(parents=True, exist_ok=True)
    if results_path.exists():
        results_path.unlink()
    gate = job_gate(args)
    with concurrent.futures.ThreadPoolExecutor(max_workers=gate.workers) as pool:
        futures = [pool.submit(gate.run, run_test, test, args) for test in longest_first(tests, args.root)]
        for future in concurrent.futures.as_completed(futures):
            name, status, reason, elapsed = future.result()
            results[name] = (status, reason, elapsed)
            print(f"{name}: {status} {reason}".rstrip(), flush=True)

    passed = failed = known_failed = known_passed = 0
    width = max(len(test[0]) for test in tests)
    print()
    print(f"{'test':<{width}}  {'result':<11}  {'seconds':>7}  note")
    for test in tests:
        name = test[0]
        status, reason, elapsed = results[name]
        if status == "pass":
            passed += 1
            label = "pass"
            if name in known:
                known_passed += 1
                reason = "listed as a known issue but passes"
        elif name in known:
            known_failed += 1
            label = "known issue"
            reason = f"{reason}; {known[name]}"
        else:
            failed += 1
            label = "FAILED"
        print(f"{name:<{width}}  {label:<11}  {elapsed:7.1f}  {reason}")
        if status != "pass":
            print(f"{'':<{width}}  log: {Path(args.build, name, 'sim.log')}")
    write_results(results_path, results)
    print()
    if known_failed:
        print(f"{known_failed} known issues failed as listed")
    if known_passed:
        print(f"{known_passed} known issues passed, remove them from {args.known}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
