#!/usr/bin/env python3
"""Run the transparent-test fault campaign in parallel simulator processes.

The simulator command is called as
    COMMAND BUILD_DIR TOP FILE_LIST SEED [PLUSARGS...]
once for each chunk of faults. Each process compiles the testbench once and
runs its chunk fault after fault. The run fails on a harness failure, a
crash or a missing result; a detection rate below the target is printed as a
missed target and does not fail it.
"""

import argparse
import concurrent.futures
import re
import shlex
import subprocess
import sys
import time
from collections import OrderedDict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import CPUS, pinned, require_taskset  # noqa: E402

TOP = "tb_tte_campaign"
FILE_LIST = "dv/campaign/tte/files.f"
CLASSES = ["stuck_at", "transition", "address_decoder", "intra_word", "inter_word", "retention"]
TARGET = 95.0

RESULT = re.compile(
    r"^RESULT (\d+) (\S+) (detected|missed) signature (\d+) engine_ecc (\d+) store_ecc (\d+) "
    r"reads (\d+) flagged (\d+) test_data_flagged (\d+) test_data (\d+) combined (\d+) changed (\d+) "
    r"cycles (\d+) harness (ok|failed) stored (\d)(\d) fault (.*)$")
FAIL_PATTERN = re.compile(
    r"\bFAIL\b|\bError\b|\bERROR\b|%Error|\bFatal\b|\bFATAL\b|%Fatal|[Aa]ssertion failed|assertion\s+\S*\s*failed"
)


def resolve_file_list(destination):
    lines = []
    for line in Path(ROOT, FILE_LIST).read_text().splitlines():
        text = line.split("//", 1)[0].strip()
        if text:
            lines.append(str(Path(ROOT, text).resolve()))
    Path(destination).write_text("\n".join(lines) + "\n")


def read_faults(path):
    faults = OrderedDict()
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if len(fields) != 11:
            sys.exit(f"{path}: unparsed line: {line}")
        faults[int(fields[0])] = fields
    return faults


def run_chunk(chunk, args, faults_path, file_list):
    number, first, count, step = chunk
    build_dir = Path(args.build, f"chunk{number:02d}").resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    command = shlex.split(args.sim) + [
        str(build_dir), TOP, str(file_list), str(args.seed),
        f"+faults={faults_path}", f"+first={first}", f"+count={count}", f"+step={step}"
    ] + shlex.split(args.plusargs)
    log_path = build_dir / "sim.log"
    start = time.monotonic()
    cpu = CPUS.acquire()
    try:
        with open(log_path, "w") as log:
            try:
                code = subprocess.run(pinned(command, cpu), cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                      timeout=args.timeout).returncode
            except subprocess.TimeoutExpired:
                code = "timeout"
    finally:
        CPUS.release(cpu)
    return number, code, log_path, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--faults", required=True)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--chunks", type=int, default=0, help="processes, default one a job")
    parser.add_argument("--first", type=int, default=0, help="first fault of the selection")
    parser.add_argument("--step", type=int, default=1, help="run every step-th fault")
    parser.add_argument("--count", type=int, default=0, help="faults to run, default all")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plusargs", default="", help="more plusargs of the testbench")
    parser.add_argument("--timeout", type=int, default=7200)
    args = parser.parse_args()
    require_taskset()

    faults_path = Path(args.faults).resolve()
    faults = read_faults(faults_path)
    selected = list(faults)[args.first::args.step]
    if args.count:
        selected = selected[:args.count]
    if not selected:
        sys.exit("no faults selected")

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    file_list = (build / "files.f").resolve()
    resolve_file_list(file_list)

    # contiguous chunks of the selection, one process each
    chunk_count = min(args.chunks or args.jobs, len(selected))
    size = -(-len(selected) // chunk_count)
    chunks = []
    for number in range(chunk_count):
        part = selected[number * size:(number + 1) * size]
        if part:
            chunks.append((number, part[0], len(part), args.step))

    print(f"campaign-tte: {len(selected)} faults in {len(chunks)} processes, {args.jobs} at once",
          flush=True)
    start = time.monotonic()
    harness = []
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = [pool.submit(run_chunk, chunk, args, faults_path, file_list) for chunk in chunks]
        for future in concurrent.futures.as_completed(runs):
            number, code, log_path, seconds = future.result()
            text = log_path.read_text(errors="replace")
            done = 0
            for line in text.splitlines():
                match = RESULT.match(line)
                if match:
                    index = int(match.group(1))
                    if index in results:
                        harness.append(f"fault {index}: two results")
                    results[index] = match
                    done += 1
                    if match.group(14) != "ok":
                        harness.append(f"fault {index}: harness failure, see {log_path}")
                elif FAIL_PATTERN.search(line):
                    harness.append(f"chunk {number}: {line.strip()}")
            if code != 0:
                harness.append(f"chunk {number}: simulator exit {code}, see {log_path}")
            if not re.search(r"^DONE ", text, re.M):
                harness.append(f"chunk {number}: no DONE line, see {log_path}")
            print(f"chunk {number}: {done} faults in {seconds:.0f} s, exit {code}", flush=True)
    wall = time.monotonic() - start

    for index in selected:
        if index not in results:
            harness.append(f"fault {index}: no result")
        elif results[index].group(2) != faults[index][1]:
            harness.append(f"fault {index}: class {results[index].group(2)}, drawn {faults[index][1]}")

    # misses
    per_class = {name: [0, 0] for name in CLASSES}
    cycles = 0
    reads = 0
    flagged = []
    flagged_reads = 0
    test_data = []
    combined = []
    print("misses:")
    for index in selected:
        match = results.get(index)
        if not match:
            continue
        name = match.group(2)
        per_class[name][1] += 1
        cycles += int(match.group(13))
        reads += int(match.group(7))
        if int(match.group(9)):
            flagged.append(f"{index} {match.group(9)} reads: {match.group(17)}")
            flagged_reads += int(match.group(9))
        if int(match.group(10)):
            test_data.append(f"{index} {match.group(10)} reads: {match.group(17)}")
        if int(match.group(11)):
            combined.append(f"{index} {match.group(11)} reads: {match.group(17)}")
        if match.group(3) == "detected":
            per_class[name][0] += 1
        else:
            print(f"  miss {index} {name}: {match.group(17)}, stored cell {match.group(15)}, "
                  f"victim cell {match.group(16)}")

    print("detection by class:")
    detected = 0
    total = 0
    for name in CLASSES:
        hit, count = per_class[name]
        detected += hit
        total += count
        if count:
            print(f"  {name:16s} {hit:5d} of {count:5d}  {100.0 * hit / count:6.2f}%")
    rate = 100.0 * detected / total if total else 0.0
    print(f"overall {detected} of {total} detected, {rate:.2f}%")
    if total:
        print(f"{cycles / total:.0f} cycles a sweep on average, {reads} reader reads checked, "
              f"{wall:.0f} s wall time")
    Path(build, "flagged_test_data_reads.txt").write_text("".join(line + "\n" for line in flagged))
    print(f"reads of test data flagged uncorrectable: {flagged_reads} in {len(flagged)} faults, "
          f"listed in {Path(build, 'flagged_test_data_reads.txt')}")
    if test_data:
        Path(build, "test_data_reads.txt").write_text("\n".join(test_data) + "\n")
        print(f"faults in which a reader saw test data without an uncorrectable flag (failures): "
              f"{len(test_data)}, listed in {Path(build, 'test_data_reads.txt')}")
    if combined:
        Path(build, "combined_reads.txt").write_text("\n".join(combined) + "\n")
        print(f"faults in which a reader of a two-cell decoder fault saw its combination with a "
              f"test state without an uncorrectable flag (counted, not failed): {len(combined)}, "
              f"listed in {Path(build, 'combined_reads.txt')}")
    if rate < TARGET:
        print(f"MISSED TARGET: detection {rate:.2f}% below {TARGET:.0f}%")
    else:
        print(f"target of {TARGET:.0f}% met")

    if harness:
        for line in harness[:50]:
            print(f"harness: {line}")
        print(f"campaign-tte: FAILED with {len(harness)} harness failures")
        return 1
    print("campaign-tte: harness passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
