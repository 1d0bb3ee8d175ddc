#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of rtl/ and run its test against the copy.

A mutant is killed when its test fails, the testbench watchdog included. A mutant
whose copy does not compile is 'no build', one whose test runs past the wall-clock
limit is 'timeout', and one whose old text is no longer in its file is 'line gone';
none of these is a kill.

A row whose test is proof:NAME is compared instead with the unmutated design by the
equivalence proof NAME of the proof list. It is 'proved equivalent' only when the
checker proves the two equal and the proof's control row, a mutant that a test kills,
comes out different under the same proof in the same run.
"""

import argparse
import concurrent.futures
import os
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

LINKED = ["dv", "syn", "model", "sw", "lint"]


def read_table(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        while len(fields) < 9:
            fields.append("")
        row = dict(zip(["id", "unit", "file", "line", "old", "new", "kind", "test", "waiver"], fields))
        rows.append(row)
    return rows


def make_tree(root, folder):
    """A copy of rtl/ beside links to the rest of the repository."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(Path(root, "rtl"), folder / "rtl")
    for name in LINKED:
        if Path(root, name).exists():
            (folder / name).symlink_to(Path(root, name).resolve())


def apply_mutant(tree, row):
    """Replace the old text on its line, or the one line that holds it if the file moved."""
    path = tree / row["file"]
    if not path.is_file():
        return False
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if 0 <= number < len(lines) and lines[number].strip() == row["old"]:
        index = number
    elif len(matches) == 1:
        index = matches[0]
    else:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def read_proofs(path):
    """Proof name to (checker, control row, checker arguments)."""
    proofs = {}
    if path and Path(path).is_file():
        for fields in run_tests.read_list(path, 3):
            proofs[fields[0]] = (fields[1], fields[2], fields[3:])
    return proofs


def run_proof(row, name, args, label=None):
    """Equivalence of the mutated copy with the repository's design: proved, different or no answer."""
    folder = Path(args.build, label or row["id"]).resolve()
    tree = folder / "tree"
    make_tree(args.root, tree)
    if not apply_mutant(tree, row):
        return "line gone"
    checker, _, arguments = args.proofs[name]
    if checker not in args.checkers:
        return "no checker"
    proof_dir = folder / f"proof-{name}"
    if proof_dir.exists():
        shutil.rmtree(proof_dir)
    proof_dir.mkdir(parents=True)
    command = shlex.split(args.checkers[checker]) + [str(proof_dir), args.root, str(tree)] + arguments
    cpu = run_tests.CPUS.acquire()
    try:
        with open(proof_dir / "proof.log", "w") as log:
            log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
            log.flush()
            process = subprocess.Popen(
                run_tests.pinned(command, cpu), stdout=log, stderr=subprocess.STDOUT,
                cwd=args.root, start_new_session=True,
            )
            try:
                status = process.wait(timeout=args.timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, 9)
                process.wait()
                return "timeout"
    finally:
        run_tests.CPUS.release(cpu)
    return {0: "proved", 1: "different"}.get(status, f"no answer (exit {status})")


def builds(check, build_dir, top):
    """Compile check of the mutated copy without a run, so that a copy that does not build is not a kill."""
    result = subprocess.run(
        shlex.split(check) + [str(build_dir), top, str(build_dir / "files.f")],
        capture_output=True,
        text=True,
    )
    (build_dir / "build_check.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0


def run_mutant(row, tests, args):
    if row["test"].startswith("proof:"):
        outcome = run_proof(row, row["test"][len("proof:"):], args)
        return row["id"], "proved equivalent" if outcome == "proved" else outcome
    folder = Path(args.build, row["id"]).resolve()
    tree = folder / "tree"
    make_tree(args.root, tree)
    if not apply_mutant(tree, row):
        return row["id"], "line gone"
    test = tests.get(row["test"])
    if test is None:
        return row["id"], "no test"
    name, top, file_list, seed, plusargs = test
    run_dir = folder / name
    run_dir.mkdir(parents=True, exist_ok=True)
    if not Path(tree, file_list).is_file():
        return row["id"], "no test"
    run_tests.resolve_file_list(Path(tree, file_list), tree, run_dir / "files.f")
    if not builds(args.check, run_dir, top):
        return row["id"], "no build"
    options = argparse.Namespace(
        build=str(folder), root=str(tree), sim=args.sim, timeout=args.timeout, one_cpu=True
    )
    _, status, reason, _ = run_tests.run_test(test, options)
    if reason.startswith("timeout"):
        return row["id"], "timeout"
    return row["id"], "killed" if status == "fail" else "survived"


def run_baseline(test, args):
    options = argparse.Namespace(
        build=str(Path(args.build, "baseline").resolve()), root=args.root, sim=args.sim,
        timeout=args.timeout, one_cpu=True
    )
    return run_tests.run_test(test, options)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--sim", required=True, help="simulator command prefix")
    parser.add_argument("--check", required=True, help="compile check command prefix: BUILD_DIR TOP FILE_LIST")
    parser.add_argument("--baseline", help="results.tsv of a test run of this tree, whose passes need no rerun")
    parser.add_argument("--build", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--proofs", help="list of equivalence proofs: name, checker, control row, arguments")
    parser.add_argument("--checker", action="append", default=[], help="NAME=COMMAND of a proof checker")
    parser.add_argument("--ids", default="", help="comma-separated rows to run")
    parser.add_argument("--known", help="known issues list; a row named there may survive and is reported")
    run_tests.add_job_arguments(parser)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()
    run_tests.require_taskset()
    args.root = str(Path(args.root).resolve())

    args.checkers = dict(item.split("=", 1) for item in args.checker)
    args.proofs = read_proofs(args.proofs)

    if not Path(args.table).is_file():
        print(f"mutants: {args.table} is missing, draw it with dv/mutants/draw.py")
        return 1
    table = read_table(args.table)
    rows = table
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    waivers = [row for row in table if row["waiver"].strip()]
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waived rows, at most two are allowed")
        return 1

    known = {}
    if args.known and Path(args.known).is_file():
        for fields in run_tests.read_list(args.known, 2):
            known[fields[0]] = " ".join(fields[1:])

    tests = {}
    for fields in run_tests.read_list(args.tests, 4):
        tests[fields[0]] = (fields[0], fields[1], fields[2], fields[3], fields[4:])

    # every test must pass unmutated before its mutants mean anything
    needed = sorted({row["test"] for row in rows if row["test"] in tests})
    baseline = {}
    if args.baseline:
        earlier = run_tests.read_results(args.baseline)
        baseline = {name: "pass" for name in needed if earlier.get(name) == "pass"}
        print(f"mutants: {len(baseline)} of {len(needed)} baseline tests passed in {args.baseline}")
    gate = run_tests.job_gate(args)
    with concurrent.futures.ThreadPoolExecutor(max_workers=gate.workers) as pool:
        missing = [name for name in needed if name not in baseline]
        for name, status, reason, _ in pool.map(lambda name: gate.run(run_baseline, tests[name], args), missing):
            baseline[name] = status
            if status != "pass":
                print(f"baseline {name}: {status} {reason}")

    # a proof counts only if its control row, a mutant that a test kills, is found different by it
    results = {}
    runnable = []
    used = sorted({row["test"][len("proof:"):] for row in rows if row["test"].startswith("proof:")})
    for row in rows:
        name = row["test"][len("proof:"):] if row["test"].startswith("proof:") else None
        if name is not None:
            if name not in args.proofs:
                results[row["id"]] = "no proof"
            else:
                runnable.append(row)
        elif row["test"] not in tests:
            results[row["id"]] = "no test"
        elif baseline.get(row["test"]) != "pass":
            results[row["id"]] = "baseline fails"
        else:
            runnable.append(row)
    by_id = {row["id"]: row for row in table}
    controls = {}
    for name in used:
        if name in args.proofs:
            control = by_id.get(args.proofs[name][1])
            controls[name] = control

    def cost(row):
        if row["test"].startswith("proof:"):
            return float("inf")
        return run_tests.estimated_cost(tests[row["test"]], args.root)

    runnable.sort(key=cost, reverse=True)
    control_results = {}
    # the proofs, the longest single runs, start first with their controls
    with concurrent.futures.ThreadPoolExecutor(max_workers=gate.workers) as pool:
        control_futures = {
            pool.submit(gate.run, run_proof, row, name, args, f"control-{name}"): name
            for name, row in controls.items() if row is not None
        }
        futures = [pool.submit(gate.run, run_mutant, row, tests, args) for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            identifier, outcome = future.result()
            results[identifier] = outcome
        for future, name in control_futures.items():
            control_results[name] = future.result()
    for name in used:
        if name not in args.proofs:
            continue
        control = controls[name]
        outcome = control_results.get(name, "no control row")
        label = args.proofs[name][1]
        print(f"proof {name}: control {label} {outcome if control else 'is not in the table'}")
        if outcome != "different":
            for row in rows:
                if row["test"] == f"proof:{name}" and results.get(row["id"]) == "proved equivalent":
                    results[row["id"]] = "proof not checked"

    failing = 0
    counts = {}
    print()
    print(f"{'id':<6} {'unit':<12} {'kind':<8} {'test':<14} result")
    for row in rows:
        outcome = results[row["id"]]
        note = ""
        if outcome == "survived" and row["waiver"].strip():
            outcome = "survived, waived"
            note = row["waiver"].strip()
        elif outcome == "survived" and row["id"] in known:
            outcome = "survived, known issue"
            note = known[row["id"]]
        elif outcome == "killed" and row["id"] in known:
            note = f"listed as a known issue but killed, remove it from {args.known}"
        elif outcome not in ("killed", "proved equivalent"):
            failing += 1
        counts[outcome] = counts.get(outcome, 0) + 1
        print(f"{row['id']:<6} {row['unit']:<12} {row['kind']:<8} {row['test']:<14} {outcome} {note}".rstrip())
    print()
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    print(f"{len(rows)} rows: {counts.get('killed', 0)} killed, "
          f"{counts.get('proved equivalent', 0)} proved equivalent, "
          f"{counts.get('survived, waived', 0)} waived, "
          f"{counts.get('survived, known issue', 0)} known issues, {failing} failing")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
