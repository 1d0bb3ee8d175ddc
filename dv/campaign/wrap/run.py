#!/usr/bin/env python3
"""Run a wrapper fault campaign, march or transparent, in parallel simulator processes.

The simulator command is called as
    COMMAND BUILD_DIR TOP FILE_LIST SEED [PLUSARGS...]
once for each chunk of faults. The run fails on a harness failure, a crash, a
missing result, bus stages other than those asked for, a verdict that differs
from the C wrapper model or, in march mode, a fail log that differs from it.
A detection rate below the target is printed as a missed target and fails the
run only with --require-target.

A march fault is detected when the march reports a failing word. A
transparent fault is detected only by the engine's own reports in one sweep
of every segment, a signature mismatch or a copy read that fails its check
bit. A flag of the check bit at the user's read after the sweep is reported
beside the figures and not counted. The sweep holds the pause elements of the
program unless --skip-pause 1 is given. Row faults run beside the six classes
and stay out of the detection figures.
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

TOP = "tb_wrap_campaign"
FILE_LIST = "dv/campaign/wrap/files.f"
CLASSES = ["stuck_at", "transition", "address_decoder", "intra_word", "inter_word", "retention"]
# row faults are run beside the population and kept out of its figures
ROW_CLASS = "row"
TARGETS = {"march": 99.0, "tte": 95.0}
# bus stages of the request, ownership, acknowledge, answer and error groups, as the bench's
# parameters are named, and the bench's own counts
STAGE_PARAMETERS = ["StagesRequest", "StagesOwn", "StagesAck", "StagesAnswer", "StagesError"]
DEFAULT_STAGES = "2,1,3,2,1"
MAX_STAGES = 4

RESULTS = {
    "march": re.compile(
        r"^RESULT (?P<index>\d+) (?P<cls>\S+) (?P<verdict>detected|missed) design (?P<design>pass|fail) "
        r"model (?P<model>pass|fail|none) words (?P<words>\d+) model_words (?P<model_words>\d+) "
        r"first (?P<first>-?\d+) model_first (?P<model_first>-?\d+) cycles (?P<cycles>\d+) "
        r"log (?P<log>agree|differ) harness (?P<harness>ok|failed) words(?P<list>.*)$"),
    "tte": re.compile(
        r"^RESULT (?P<index>\d+) (?P<cls>\S+) (?P<verdict>detected|missed) signature (?P<signature>\d+) "
        r"copy (?P<copy>\d+) segments_failed (?P<segments>\d+) model_copy (?P<model_copy>\d+) "
        r"model_mismatch (?P<model_mismatch>\d+) read_flagged (?P<flagged>\d+) read_wrong (?P<wrong>\d+) "
        r"changed (?P<changed>\d+) cycles (?P<cycles>\d+) harness (?P<harness>ok|failed) cell (?P<cell>\d)$"),
}
FAULT = re.compile(r"^FAULT (\d+) (.*)$")
STAGES = re.compile(r"^STAGES request (\d+) own (\d+) ack (\d+) answer (\d+) error (\d+)$")
FAIL_PATTERN = re.compile(
    r"\bFAIL\b|\bError\b|\bERROR\b|%Error|\bFatal\b|\bFATAL\b|%Fatal|[Aa]ssertion failed|assertion\s+\S*\s*failed"
)


def stage_counts(text):
    fields = text.split(",")
    if len(fields) != len(STAGE_PARAMETERS) or not all(re.fullmatch(r"[0-9]", field) for field in fields):
        raise argparse.ArgumentTypeError(f"{text!r}: five counts of 0 to {MAX_STAGES}, as R,O,A,N,E")
    counts = tuple(int(field) for field in fields)
    if max(counts) > MAX_STAGES:
        raise argparse.ArgumentTypeError(f"{text!r}: a count above {MAX_STAGES}")
    return counts


def resolve_file_list(destination, stages):
    lines = [f"-G{name}={count}" for name, count in zip(STAGE_PARAMETERS, stages)]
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


def run_chunk(chunk, args, faults, file_list):
    number, part = chunk
    build_dir = Path(args.build, f"chunk{number:02d}").resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    faults_path = build_dir / "faults.txt"
    faults_path.write_text("".join(" ".join(faults[index]) + "\n" for index in part))
    command = shlex.split(args.sim) + [
        str(build_dir), TOP, str(file_list), str(args.seed), f"+mode={args.mode}",
        f"+faults={faults_path}", f"+count={len(part)}", f"+hold={args.hold}", f"+skip_pause={args.skip_pause}"
    ]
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
    parser.add_argument("--mode", choices=["march", "tte"], required=True)
    parser.add_argument("--faults", required=True)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--chunks", type=int, default=0, help="processes, default four a job")
    parser.add_argument("--first", type=int, default=0, help="first fault of the selection")
    parser.add_argument("--step", type=int, default=1, help="run every step-th fault")
    parser.add_argument("--count", type=int, default=0, help="faults to run, default all")
    parser.add_argument("--rows", type=int, default=-1,
                        help="row faults to run as well, default all with the whole population, else none")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--hold", type=int, default=0, help="cycles from the fill to the sweep (transparent)")
    parser.add_argument("--skip-pause", type=int, choices=[0, 1], default=0,
                        help="transparent sweep with the pause elements skipped (1) or held (0)")
    parser.add_argument("--stages", type=stage_counts, default=stage_counts(DEFAULT_STAGES),
                        help=f"bus stages of the request, ownership, acknowledge, answer and error "
                             f"groups, default {DEFAULT_STAGES}")
    parser.add_argument("--require-target", action="store_true",
                        help="fail the run when the detection rate misses the target")
    parser.add_argument("--name", default="", help="campaign name in the report")
    parser.add_argument("--timeout", type=int, default=7200)
    args = parser.parse_args()
    require_taskset()
    campaign = args.name or f"campaign-{args.mode}-wrap"

    faults_path = Path(args.faults).resolve()
    faults = read_faults(faults_path)
    singles = [index for index in faults if faults[index][1] != ROW_CLASS]
    rows = [index for index in faults if faults[index][1] == ROW_CLASS]
    selected = singles[args.first::args.step]
    if args.count:
        selected = selected[:args.count]
    row_count = args.rows if args.rows >= 0 else (len(rows) if not args.count and args.step == 1 else 0)
    selected += rows[:row_count]
    if not selected:
        sys.exit("no faults selected")

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    file_list = (build / "files.f").resolve()
    resolve_file_list(file_list, args.stages)
    stages_text = ",".join(str(count) for count in args.stages)

    # contiguous chunks of the selection, one process each
    chunk_count = min(args.chunks or 4 * args.jobs, len(selected))
    size = -(-len(selected) // chunk_count)
    chunks = []
    for number in range(chunk_count):
        part = selected[number * size:(number + 1) * size]
        if part:
            chunks.append((number, part))

    print(f"{campaign}: {len(selected)} faults in {len(chunks)} processes, {args.jobs} at once, "
          f"bus stages {stages_text}"
          + (f", data held {args.hold} cycles before the sweep, pause elements "
             + ("skipped" if args.skip_pause else "held") if args.mode == "tte" else ""), flush=True)
    start = time.monotonic()
    harness = []
    results = {}
    described = {}
    cpu_seconds = 0.0
    pattern = RESULTS[args.mode]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = [pool.submit(run_chunk, chunk, args, faults, file_list) for chunk in chunks]
        for future in concurrent.futures.as_completed(runs):
            number, code, log_path, seconds = future.result()
            cpu_seconds += seconds
            text = log_path.read_text(errors="replace")
            done = 0
            built = [tuple(int(count) for count in match.groups())
                     for match in map(STAGES.match, text.splitlines()) if match]
            if built != [args.stages]:
                harness.append(f"chunk {number}: bus stages built {built or 'not reported'}, "
                               f"asked for {stages_text}, see {log_path}")
            for line in text.splitlines():
                match = pattern.match(line)
                fault_line = FAULT.match(line)
                if match:
                    index = int(match.group("index"))
                    if index in results:
                        harness.append(f"fault {index}: two results")
                    results[index] = match
                    done += 1
                    if match.group("harness") != "ok":
                        harness.append(f"fault {index}: harness failure, see {log_path}")
                elif fault_line:
                    described[int(fault_line.group(1))] = fault_line.group(2)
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
        elif results[index].group("cls") != faults[index][1]:
            harness.append(f"fault {index}: class {results[index].group('cls')}, drawn {faults[index][1]}")

    per_class = {name: [0, 0] for name in CLASSES}
    disagreements = []
    flagged_later = []
    silent = []
    cycles = 0
    cycles_rows = 0
    print("misses:")
    for index in selected:
        match = results.get(index)
        if not match:
            continue
        text = described.get(index, " ".join(faults[index][3:]))
        name = match.group("cls")
        per_class.setdefault(name, [0, 0])[1] += 1
        if name == ROW_CLASS:
            cycles_rows += int(match.group("cycles"))
        else:
            cycles += int(match.group("cycles"))
        detected = match.group("verdict") == "detected"
        if detected:
            per_class[name][0] += 1
        if args.mode == "march":
            if match.group("model") != "none" and match.group("design") != match.group("model"):
                disagreements.append(f"fault {index} ({text}): model says {match.group('model')}, "
                                     f"design says {match.group('design')}")
            elif match.group("log") != "agree":
                disagreements.append(
                    f"fault {index} ({text}): model fails {match.group('model_words')} words from "
                    f"{match.group('model_first')}, design logged {match.group('words')} words:"
                    f"{match.group('list')}")
            if not detected:
                print(f"  miss {index} {name}: {text}")
        else:
            model_detects = int(match.group("model_copy")) != 0 or int(match.group("model_mismatch")) != 0
            if name != ROW_CLASS and model_detects != detected:
                disagreements.append(
                    f"fault {index} ({text}): model {'detects' if model_detects else 'passes'} "
                    f"(copy {match.group('model_copy')}, mismatch {match.group('model_mismatch')}), "
                    f"engine {'detects' if detected else 'passes'} (signature {match.group('signature')}, "
                    f"copy {match.group('copy')})")
            flagged = int(match.group("flagged"))
            wrong = int(match.group("wrong"))
            if not detected and name != ROW_CLASS:
                if flagged:
                    flagged_later.append(index)
                if wrong:
                    silent.append(index)
                after = ("flagged by the check bit at the next functional read" if flagged else
                         "no word changed at the next functional read" if not wrong else "")
                if wrong:
                    after = (after + ", " if flagged else "") + f"{wrong} words read wrong without the flag"
                print(f"  miss {index} {name}: {text}; cell held {match.group('cell')}; {after}")

    print("detection by class:")
    detected_total = 0
    total = 0
    for name in CLASSES:
        hit, count = per_class[name]
        detected_total += hit
        total += count
        if count:
            print(f"  {name:16s} {hit:5d} of {count:5d}  {100.0 * hit / count:6.2f}%")
    rate = 100.0 * detected_total / total if total else 0.0
    print(f"overall {detected_total} of {total} detected, {rate:.2f}%")
    if ROW_CLASS in per_class:
        hit, count = per_class[ROW_CLASS]
        print(f"row faults, outside the population: {hit} of {count} detected")
    if total:
        print(f"{cycles / total:.0f} cycles a fault on average, {wall:.0f} s wall time, "
              f"{cpu_seconds:.0f} s in simulator processes")
    if args.mode == "tte":
        print(f"misses flagged by the check bit at the next functional read (not counted as detected): "
              f"{len(flagged_later)}, which would make "
              f"{100.0 * (detected_total + len(flagged_later)) / max(total, 1):.2f}%")
        print(f"misses with a word read wrong without the flag at the next functional read: {len(silent)}"
              + (": " + " ".join(str(index) for index in silent) if silent else ""))
    target = TARGETS[args.mode]
    missed = rate < target
    if missed:
        print(f"MISSED TARGET: detection {rate:.2f}% below {target:.0f}%")
    else:
        print(f"target of {target:.0f}% met")

    for line in disagreements:
        print(f"DISAGREE {line}")
    for line in harness[:50]:
        print(f"harness: {line}")
    if harness or disagreements:
        print(f"{campaign}: FAILED with {len(harness)} harness failures and {len(disagreements)} "
              f"disagreements with the model")
        return 1
    if missed and args.require_target:
        print(f"{campaign}: FAILED, target missed")
        return 1
    print(f"{campaign}: harness passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
