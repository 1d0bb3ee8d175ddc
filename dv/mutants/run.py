#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of rtl/ and run its test against the copy.

A mutant is killed when its test fails, the testbench watchdog included. A mutant
whose copy does not compile is 'no build', one whose test runs past the wall-clock
limit is 'timeout', and one whose old text is no longer in its file is 'line gone';
none of these is a kill.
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
    parser.add_argument("--enabled", help="file listing the units whose mutants run")
    parser.add_argument("--ids", default="", help="comma-separated rows to run")
    parser.add_argument("--known", help="known issues list; a row named there may survive and is reported")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()
    run_tests.require_taskset()
    args.root = str(Path(args.root).resolve())

    units = None
    if args.enabled:
        units = set()
        if Path(args.enabled).is_file():
            for line in Path(args.enabled).read_text().splitlines():
                words = line.split("#", 1)[0].split()
                if words:
                    units.add(words[0])
        if not units:
            print("mutants: no unit enabled")
            print("0 killed, 0 survived")
            return 0

    if not Path(args.table).is_file():
        print(f"mutants: {args.table} is missing, draw it with dv/mutants/draw.py")
        return 1
    rows = read_table(args.table)
    if units is not None:
        missing = units - {row["unit"] for row in rows}
        if missing:
            print("mutants: no rows for enabled units " + ", ".join(sorted(missing)))
            return 1
        rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    waivers = [row for row in read_table(args.table) if row["waiver"].strip()]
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
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        missing = [name for name in needed if name not in baseline]
        for name, status, reason, _ in pool.map(lambda name: run_baseline(tests[name], args), missing):
            baseline[name] = status
            if status != "pass":
                print(f"baseline {name}: {status} {reason}")

    results = {}
    runnable = [row for row in rows if baseline.get(row["test"]) == "pass"]
    for row in rows:
        if row["test"] not in tests:
            results[row["id"]] = "no test"
        elif baseline.get(row["test"]) != "pass":
            results[row["id"]] = "baseline fails"
    runnable.sort(key=lambda row: run_tests.estimated_cost(tests[row["test"]], args.root), reverse=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_mutant, row, tests, args) for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            identifier, outcome = future.result()
            results[identifier] = outcome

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
        elif outcome != "killed":
            failing += 1
        counts[outcome] = counts.get(outcome, 0) + 1
        print(f"{row['id']:<6} {row['unit']:<12} {row['kind']:<8} {row['test']:<14} {outcome} {note}".rstrip())
    print()
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    print(f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
