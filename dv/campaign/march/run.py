#!/usr/bin/env python3
"""Fault campaign of the default march program.

Draws the fault population from a fixed seed into the build folder, runs it in
chunks of faults per simulator process, and prints the misses and the
detection by class. Exits non-zero on a model disagreement, a harness failure
or a missing result.
"""

import argparse
import concurrent.futures
import os
import random
import re
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from run_tests import CPUS, pinned, require_taskset, resolve_file_list  # noqa: E402

SEED = 20261220
POPULATION = 2000
CI_STRIDE = 49
CI_COUNT = 40
TARGET = 99.0
TOP = "tb_march_campaign"
FILE_LIST = "dv/campaign/march/files.f"

WORDS = 1024
WIDTH = 55
ADDR_BITS = 10
TILE_WORDS = 64
RETENTION_MIN = 425
RETENTION_MAX = 42500

CLASSES = ["stuck_at", "transition", "decoder", "intra_coupling", "inter_coupling", "retention"]
KINDS = [
    "stuck_at",
    "transition",
    "addr_no_cell",
    "addr_other_cell",
    "addr_multi_cell",
    "coupling_inversion",
    "coupling_idempotent",
    "coupling_state",
    "retention",
]
KIND = {name: number for number, name in enumerate(KINDS)}

RESULT = re.compile(r"^RESULT (\d+) (\S+) verdict (pass|fail) model (pass|fail) words (\d+) cycles (\d+)( disagree)?$")


def draw():
    """The population as rows of index, class, kind, addr, bit, partner addr, partner bit, trigger, value, cycles."""
    generator = random.Random(SEED)

    def pick(count):
        return int(generator.random() * count)

    rows = []
    for index in range(POPULATION):
        fault_class = CLASSES[index % len(CLASSES)]
        addr = pick(WORDS)
        bit = pick(WIDTH)
        partner_addr, partner_bit, trigger, value, cycles = addr, bit, 0, pick(2), 0
        if fault_class == "stuck_at":
            kind = KIND["stuck_at"]
        elif fault_class == "transition":
            kind = KIND["transition"]
        elif fault_class == "decoder":
            kind = KIND[("addr_no_cell", "addr_other_cell", "addr_multi_cell")[pick(3)]]
            if kind != KIND["addr_no_cell"]:
                partner_addr = addr ^ (1 << pick(ADDR_BITS))
        elif fault_class == "retention":
            kind = KIND["retention"]
            cycles = round(RETENTION_MIN * (RETENTION_MAX / RETENTION_MIN) ** generator.random())
            cycles = min(max(cycles, RETENTION_MIN), RETENTION_MAX)
        else:
            kind = KIND[("coupling_inversion", "coupling_idempotent", "coupling_state")[pick(3)]]
            trigger = pick(2)
            step = 1 if pick(2) else -1
            if fault_class == "intra_coupling":
                if not 0 <= bit + step < WIDTH:
                    step = -step
                partner_bit = bit + step
            else:
                if (addr + step) // TILE_WORDS != addr // TILE_WORDS or not 0 <= addr + step < WORDS:
                    step = -step
                partner_addr = addr + step
        rows.append([index, fault_class, kind, addr, bit, partner_addr, partner_bit, trigger, value, cycles])
    return rows


def describe(row):
    index, fault_class, kind, addr, bit, partner_addr, partner_bit, trigger, value, cycles = row
    text = f"{index:4d} {fault_class:14s} {KINDS[kind]:19s} word {addr:4d} bit {bit:2d}"
    if kind in (KIND["addr_other_cell"], KIND["addr_multi_cell"]):
        text += f" partner word {partner_addr}"
    if kind >= KIND["coupling_inversion"] and kind <= KIND["coupling_state"]:
        text += f" victim word {partner_addr} bit {partner_bit} trigger {trigger}"
    if kind != KIND["addr_other_cell"]:
        text += f" value {value}"
    if kind == KIND["retention"]:
        text += f" cycles {cycles}"
    return text


def run_chunk(number, rows, args):
    chunk_dir = Path(args.build, f"chunk{number:03d}").resolve()
    chunk_dir.mkdir(parents=True, exist_ok=True)
    faults = chunk_dir / "faults.txt"
    faults.write_text("".join(" ".join(str(field) for field in row) + "\n" for row in rows))
    files = chunk_dir / "files.f"
    resolve_file_list(Path(args.root, FILE_LIST), args.root, files)
    log_path = chunk_dir / "sim.log"
    command = shlex.split(args.sim) + [str(chunk_dir), TOP, str(files), "1", f"+faults={faults}"]
    start = time.monotonic()
    cpu = CPUS.acquire()
    try:
        with open(log_path, "w") as log:
            log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
            log.flush()
            process = subprocess.Popen(pinned(command, cpu), cwd=args.root, stdout=log,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            try:
                status = process.wait(timeout=args.timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                status = "timeout"
    finally:
        CPUS.release(cpu)
    text = log_path.read_text(errors="replace")
    results = {}
    for line in text.splitlines():
        match = RESULT.match(line.strip())
        if match:
            results[int(match.group(1))] = match
    problems = [line for line in text.splitlines() if line.startswith("ERROR")]
    if status != 0:
        problems.append(f"chunk {number}: simulator exit status {status}, log {log_path}")
    if f"PASS {TOP}" not in text and status == 0:
        problems.append(f"chunk {number}: no PASS line, log {log_path}")
    return number, results, problems, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/campaign/march")
    parser.add_argument("--sim", default="tools/sim.sh")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--subset", choices=["all", "ci"], default="all")
    parser.add_argument("--chunk", type=int, default=500, help="most faults per simulator process")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per simulator process")
    parser.add_argument("--root", default=str(Path(__file__).resolve().parents[3]))
    args = parser.parse_args()
    require_taskset()
    args.root = str(Path(args.root).resolve())
    args.build = str(Path(args.build).resolve())
    Path(args.build).mkdir(parents=True, exist_ok=True)

    population = draw()
    Path(args.build, "faults.txt").write_text(
        "".join(" ".join(str(field) for field in row) + "\n" for row in population))
    if args.subset == "ci":
        selected = [population[index * CI_STRIDE] for index in range(CI_COUNT)]
    else:
        selected = population
    chunk_size = max(1, min(args.chunk, -(-len(selected) // max(1, args.jobs))))
    chunks = [selected[start:start + chunk_size] for start in range(0, len(selected), chunk_size)]
    print(f"march campaign: {len(selected)} faults from seed {SEED}, {len(chunks)} simulator runs, "
          f"{args.jobs} at a time", flush=True)

    results = {}
    problems = []
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_chunk, number, rows, args) for number, rows in enumerate(chunks)]
        for future in concurrent.futures.as_completed(futures):
            number, chunk_results, chunk_problems, elapsed = future.result()
            results.update(chunk_results)
            problems.extend(chunk_problems)
            print(f"  run {number}: {len(chunk_results)} results in {elapsed:.0f} s", flush=True)

    # tally
    by_class = {name: [0, 0] for name in CLASSES}
    misses = []
    disagreements = []
    for row in selected:
        match = results.get(row[0])
        if match is None:
            problems.append(f"no result for fault {describe(row)}")
            continue
        verdict, model = match.group(3), match.group(4)
        if verdict != model or match.group(7):
            disagreements.append(f"{describe(row)}: verdict {verdict}, model {model}")
        by_class[row[1]][1] += 1
        if verdict == "fail":
            by_class[row[1]][0] += 1
        else:
            misses.append(row)

    print()
    print(f"misses ({len(misses)}):")
    for row in misses:
        print("  miss " + describe(row))
    print()
    print(f"{'class':16s} {'detected':>9s} {'faults':>7s} {'rate':>8s}")
    detected = tested = 0
    for name in CLASSES:
        hit, total = by_class[name]
        detected += hit
        tested += total
        rate = 100.0 * hit / total if total else 0.0
        print(f"{name:16s} {hit:9d} {total:7d} {rate:7.2f}%")
    overall = 100.0 * detected / tested if tested else 0.0
    print(f"{'overall':16s} {detected:9d} {tested:7d} {overall:7.2f}%")
    print(f"elapsed {time.monotonic() - start:.0f} s")
    print()
    for line in disagreements:
        print("DISAGREE " + line)
    for line in problems:
        print("HARNESS " + line)
    target_met = tested == len(selected) and overall >= TARGET
    print(f"detection {overall:.2f}% {'meets' if target_met else 'misses'} the {TARGET:.0f}% target "
          f"({args.subset}, {tested} of {len(selected)} faults)")
    failed = bool(disagreements or problems)
    print(f"march campaign: {'FAILED' if failed else 'passed'}, {len(disagreements)} disagreements, "
          f"{len(problems)} harness failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
