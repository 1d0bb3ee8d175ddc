#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table.

Candidate lines of the unit files are split into control and data lines, half of
the draw is taken from each with shuf and a fixed random source, and each line
gets one fault from a fixed list of operators. A draw can be confined to files, to the
lines changed since a git revision, or to one kind. Rows already in the table are
kept as they are; a later draw only appends.
"""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

HEADER = [
    "# Deliberate test bugs: every row is a one-line fault that dv/mutants/run.py applies",
    "# to a copy of rtl/ to check that the named test catches it. Never apply them to rtl/.",
    "# A waived row carries its reason in the last column (at most two waivers).",
]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test", "waiver"]

# operators, in a fixed order: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("plus-one-to-two", r"\+ 1'b1\b", "+ 2'd2"),
    ("plus-one-to-minus", r"\+ 1\b(?!')", "- 1"),
    ("minus-one-to-plus", r"- 1'b1\b", "+ 1'b1"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("invert-if", r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
    ("drop-or-term", r" \| [A-Za-z_][\w.\[\]]*", ""),
    ("drop-and-term", r" & [A-Za-z_~!][\w.\[\]]*", ""),
    ("drop-not", r"(?<![!~])!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"(?<![!~])~(?=[A-Za-z_(])", ""),
    ("constant-plus-one", r"\b(\d+)'d(\d+)\b", None),
]
CONTROL_OPERATORS = {
    "eq-to-ne", "ne-to-eq", "and-to-or", "or-to-and", "lt-to-le", "gt-to-ge", "ge-to-gt",
    "zero-to-one", "one-to-zero", "invert-if", "drop-not",
}
DATA_OPERATORS = {
    "plus-one-to-two", "plus-one-to-minus", "minus-one-to-plus", "drop-or-term",
    "drop-and-term", "drop-invert", "constant-plus-one",
}

CONTROL_PATTERN = re.compile(
    r"\bif \(|\bcase\b|\?|^\s*(assign\s+)?\w*(state|valid|busy|done|ready|grant|start|"
    r"pending|full|empty|active|enable|en|req|pop|push|clear|last|stall|armed|draining|"
    r"cleared|queued|match|keep|take|mismatch|overflow|gnt|fail|pass|is_\w+)\w*"
    r"(\[[^]]*\])*\s*(<=|=)(?!=)"
)
SKIP_PATTERN = re.compile(
    r"^\s*(//|module\b|endmodule|input\b|output\b|import\b|localparam\b|parameter\b|"
    r"typedef\b|logic\b|assert\b|a_\w+\s*:|`|function\b|endfunction|task\b|\.\w+\s*\(|"
    r"for\s*\(|while\b|end\b|begin\b|else\s+begin)"
)


def unit_files(root):
    files = []
    for path in sorted(Path(root, "rtl").glob("pcs_*.sv")):
        if path.name in ("pcs_pkg.sv", "pcs_mbist.sv"):
            continue
        files.append(path)
    return files


def unit_of(path, root="."):
    """The unit of a file: pcs_<unit>.sv or a helper file pcs_<unit>_<part>.sv."""
    name = path.stem[len("pcs_"):]
    parts = name.split("_")
    for length in range(1, len(parts) + 1):
        unit = "_".join(parts[:length])
        if Path(root, "rtl", f"pcs_{unit}.sv").is_file():
            return unit
    return name


def strip_comment(text):
    return text.split("//", 1)[0]


def mutate(text, kind):
    """Return (operator, new line) for the operator chosen for this line and kind, or None."""
    code = strip_comment(text)
    allowed = CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS
    applicable = []
    for name, pattern, replacement in OPERATORS:
        if name in allowed and re.search(pattern, code):
            applicable.append((name, pattern, replacement))
    if not applicable:
        return None
    digest = int(hashlib.sha256(text.encode()).hexdigest(), 16)
    name, pattern, replacement = applicable[digest % len(applicable)]
    if replacement is None:
        new_code = re.sub(
            pattern,
            lambda match: f"{match.group(1)}'d{int(match.group(2)) + 1}",
            code,
            count=1,
        )
    else:
        new_code = re.sub(pattern, replacement, code, count=1)
    if new_code == code:
        return None
    return name, text.replace(code, new_code, 1)


def kind_of(text):
    """Control: conditions, state and flags. Data: arithmetic and bit operations on values."""
    code = strip_comment(text)
    if CONTROL_PATTERN.search(code):
        return "control" if mutate(text, "control") else None
    if mutate(text, "data"):
        return "data"
    if mutate(text, "control"):
        return "control"
    return None


def changed_lines(root, relative, since):
    """Line numbers of the file that differ from its text at the revision since, blanks aside."""
    result = subprocess.run(
        ["git", "-C", str(root), "diff", "--ignore-all-space", "--unified=0", since, "--", relative],
        capture_output=True,
        text=True,
        check=True,
    )
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(start, start + count))
    return numbers


def candidates(root, units=None, since=None, files=None):
    control, data = [], []
    for path in unit_files(root):
        if units and unit_of(path, root) not in units:
            continue
        relative = path.relative_to(root).as_posix()
        if files and relative not in files:
            continue
        changed = changed_lines(root, relative, since) if since else None
        in_block = False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            if re.match(r"\s*(always_ff|always_comb|always_latch|assign)\b", line):
                in_block = True
            # lines naming the reset are left out, the statements of a reset branch are not
            if SKIP_PATTERN.match(line) or not strip_comment(line).strip() or "rst_ni" in line:
                continue
            if not in_block and not re.match(r"\s*assign\b", line):
                continue
            if changed is not None and number not in changed:
                continue
            kind = kind_of(line)
            if kind is None:
                continue
            key = f"{relative}\t{number}"
            if kind == "control":
                control.append(key)
            else:
                data.append(key)
    return control, data


def random_source(path, seed):
    """A deterministic byte stream for shuf, from a chain of hashes of the seed."""
    block = hashlib.sha256(seed.encode()).digest()
    with open(path, "wb") as stream:
        for _ in range(1 << 15):
            block = hashlib.sha256(block).digest()
            stream.write(block)


def shuffle(lines, count, source):
    if not lines or count == 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def test_for(root, relative, tests_list):
    """The first test whose file list names the file, a test named after the unit first."""
    unit = unit_of(Path(relative), root)
    rows = []
    for line in Path(tests_list).read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if len(fields) >= 4:
            rows.append(fields)
    rows.sort(key=lambda fields: 0 if unit in fields[0] else 1)
    for fields in rows:
        file_list = Path(root, fields[2])
        if not file_list.is_file():
            continue
        listed = " ".join(run_tests.expand_file_list(file_list, root)).split()
        if str(Path(root, relative).resolve()) in listed:
            return fields[0]
    return "none"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--seed", default="pocosin-mutants")
    parser.add_argument("--unit", action="append", help="draw from this unit only, repeatable")
    parser.add_argument("--file", action="append", help="draw from this file only, repeatable")
    parser.add_argument("--since", help="draw only from lines changed since this git revision")
    parser.add_argument(
        "--kind", choices=["both", "control", "data"], default="both",
        help="half of the draw from each kind, or all of it from one",
    )
    args = parser.parse_args()

    table = Path(args.table)
    rows = []
    if table.is_file():
        for line in table.read_text().splitlines():
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            rows.append(line.split("\t"))
    taken = {(row[2], row[3]) for row in rows}
    next_id = 1 + max([int(row[0][1:]) for row in rows] or [0])

    control, data = candidates(args.root, args.unit, args.since, args.file)
    control = [key for key in control if tuple(key.split("\t")) not in taken]
    data = [key for key in data if tuple(key.split("\t")) not in taken]
    print(f"candidate lines: {len(control)} control, {len(data)} data")

    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder, "random.bin")
        random_source(source, f"{args.seed}-{len(rows)}")
        control_count = {"both": args.count // 2, "control": args.count, "data": 0}[args.kind]
        drawn = [(key, "control") for key in shuffle(control, control_count, source)]
        drawn += [(key, "data") for key in shuffle(data, args.count - control_count, source)]
    if len(drawn) < args.count:
        sys.exit(f"only {len(drawn)} lines could be drawn, {args.count} asked")

    added = []
    for key, kind in drawn:
        relative, number = key.split("\t")
        text = Path(args.root, relative).read_text().splitlines()[int(number) - 1]
        operator, new_text = mutate(text, kind)
        unit = unit_of(Path(relative), args.root)
        test = test_for(args.root, relative, args.tests)
        added.append(
            [f"m{next_id:03d}", unit, relative, number, text.strip(), new_text.strip(), kind, test, ""]
        )
        print(f"m{next_id:03d} {kind:7} {relative}:{number} {operator} -> {test}")
        next_id += 1

    with open(table, "w") as stream:
        stream.write("\n".join(HEADER) + "\n")
        stream.write("\t".join(COLUMNS) + "\n")
        for row in rows + added:
            stream.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added to {table}, {len(rows) + len(added)} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
