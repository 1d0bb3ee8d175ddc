#!/usr/bin/env python3
"""Line and branch coverage of the RTL under Verilator.

Every distinct (top, file list) pair of the test list is compiled once with
coverage, then each of its tests runs with its own seed and plusargs. The
results are merged by verilator_coverage and reported per file against the
target. Exclusions come from the exclusions file (their points are dropped
before the merge) and from coverage_off pragmas in rtl/.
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
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run_tests import FAIL_PATTERN, estimated_cost, expand_file_list, read_list, resolve_file_list  # noqa: E402

VERILATE_OPTIONS = [
    "--main",
    "--exe",
    "--timing",
    "--coverage-line",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "--output-split",
    "20000",
    "--output-split-cfuncs",
    "5000",
]

# V3Gate alone takes minutes on the top-level testbench and the model runs as fast without it;
# on the unit testbenches it shortens both the compile and the run
# the test step runs the top-level tests with their assertions, which took a third of each run here
TOP_LEVEL_OPTIONS = ["-fno-gate", "--no-assert"]

# checkers under a second simulator, and five unit testbenches read their failure counts
UNIT_OPTIONS = ["--assert"]

# -O1 for the design's evaluation; the testbench's timed processes, about two thirds of the C++ of
# a top-level build, compile four times faster at -O0 and run seldom, so they go to the slow list
MAKE_VARIABLES = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# a function definition in Verilator's C++, and the testbench's timed processes, forks and DPI wrappers
DEFINITION = re.compile(r"^[A-Za-z_][\w:<>*&, /]*?\b(\w+)\(.*\{\s*$")
SLOW_FUNCTION = re.compile(r"__Vtiming|__Vfork|__Vdpiimwrap")

# counts printed by the tests for the cover points of the test plan
COVER_COUNTS = [
    ("forwarding over the whole window", "accum", r"forwarding window measured (\d+)"),
    ("read and write of one word in one cycle", "accum", r"same-cycle read and write (\d+)"),
    ("boundary on every channel", "tb_bank_map", r"aligned cycles (\d+)"),
    ("exchange of a disabled channel", "tb_bank_map", r"disabled channel (\d+)"),
    ("exchange of a disabled channel", "tb_bank_map", r"second readout bank (\d+)"),
    ("armed bank read out and cleared", "tb_bank_map", r"armed bank done at boundary (\d+)"),
    ("overrun and dropped slot", "tb_bank_map", r"coverage: overruns (\d+)"),
    ("overrun and dropped slot", "backpressure", r"(\d+) slots dropped"),
    ("swap falling due while readout is stalled", "backpressure", r"(\d+) tests passed during stalls"),
    ("swap falling due while readout is stalled", "dr2_disable", r"round \d+: (\d+) exchanges seen while channel"),
    ("last spare failing its test", "rotation", r"ALARM_STATUS \S+ after the (last) spare failed"),
    ("length change landing on an exchange", "commit", r"commit: bank \d+ of channel \d+ (went) to testing"),
    ("APB reference write against a readout read", "dr4_ref_race", r"after the store write: (\d+) samples"),
    ("APB reference write against a readout read", "ref_store", r"offset -?\d+ write granted -?\d+ read granted -?\d+, read saw (\w+)"),
    ("scrub write-back racing a write", "ref_store", r"(\d+) of \d+ write-backs dropped"),
    ("FIFO full and reports lost", "ecc_errors", r"FIFO_LOST (\d+)"),
    ("FIFO full and reports lost", "err_log", r"popped, (\d+) lost"),
    ("W1C clear and new cause in one cycle", "w1c_cause", r"same-cycle cases (\d+)"),
    ("reset in every boot phase", "boot_reset", r"^boot_reset: reset in the (\w+) phase"),
    ("fuse request without an answer", "fuse_timeout", r"^fuse_timeout round \d+: word \d+ (requested)"),
    ("banks competing for the CAM at boot", "boot_cam_order", r"^boot_cam_order: (\d+) outcomes of the CAM order seen"),
    ("boot-test strap changed in its sampling cycle", "boot_strap_edge", r"^boot_strap_edge: \d+ boots, (\d+) changed in the sampling cycle"),
    ("spares gated and woken at the pace", "pwr_gating", r"^pwr_gating: \d+ tests, \d+ exchanges, (\d+) banks gated"),
    ("exchange placed around a gating decision", "pwr_pg1_stall", r"^pwr_pg1_stall, check ending -?\d+ cycles from the idle: (placed)"),
    ("failing wake check", "pwr_wake_fail_cam", r"PWR_WAKE_FAILS (\d+)"),
    ("power timeout", "pwr_timeout", r"alarm latency at fault_o, power (timeout) of a"),
    ("spurious acknowledge on a bank in service", "pwr_pg2_rise", r"synchronized acknowledge (rise) in service"),
    ("reset in a handshake state", "pwr_reset", r"^pwr_reset \w+: reset (released)"),
    ("gating turned off while a spare is entering", "pwr_live_toggle", r"^pwr_live_toggle: spare \d+ (entering) from \d+, gating off"),
    ("every coarse width", "zoom_map", r"^zoom_map cover: accepted events by coarse width k 0 to 3:.*, least (\d+)$"),
    ("every fine width", "zoom_map", r"^zoom_map cover: accepted fine-region events by fine width f 0 to 3:.*, least (\d+)$"),
    ("zoom on and zoom off", "zoom_map", r"^zoom_map cover: accepted events with zoom off and on:.*, least (\d+)$"),
    ("slots with zoom on and no fine region", "zoom_map", r"^zoom_map cover: slots with zoom on and no fine region:.*, least (\d+)$"),
    ("events at every window edge", "zoom_map", r"^zoom_map cover: accepted events at W - 1, W, the last tick and one past it:.*, least (\d+)$"),
    ("fine beats with two reference reads", "zoom_map", r"^zoom_map cover: fine beats with two reference reads: \d+, least (\d+)$"),
    ("corrupted reference word under fine beats", "zoom_ref_errors", r"^zoom_ref_errors: .* read by (\d+) beats"),
    ("march on every wrapper geometry", "wrap_march", r"^wrap_march: wrapper \d+ \(\d+ x \d+, \d+ per row\), pauses skipped: model (\d+) operations"),
    ("transparent sweep of every wrapper geometry", "wrap_transparent", r"^wrap_transparent: wrapper \d+: .*model tests \d+ segments \d+ sweeps (\d+)"),
    ("every wrapper protocol error", "wrap_protocol", r"^alarm latency, wrapper \d+ (answer timeout|stray answer|descriptor|acknowledge early|acknowledge late|access while owned):"),
    ("withdrawal racing a late acknowledge", "wrap_drain", r"^wrap_drain: \d+ grants, (\d+) withdrawals"),
    ("wrapper reset in each handshake state", "wrap_reset", r"^wrap_reset: wrapper \d+ reset when (idle|requesting|granted)"),
    ("wrapper that never grants until overdue", "wrap_overdue", r"^wrap_overdue: deadline restarted at \d+, fault_o at \d+, (\d+) grant timeouts"),
]


# a top-level front end allocates up to about 1 GB (16 channels); the guard leaves room for twice that
FRONT_END_BYTES = 2 << 30


def log(message):
    print(message, flush=True)


def build_key(top, file_list):
    return f"{top}__{Path(file_list).with_suffix('').as_posix().replace('/', '_')}"


def read_exclusions(path):
    """Rows of FILE LINES REASON; LINES is N or N-M."""
    rows = []
    if not Path(path).is_file():
        return rows
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or not re.fullmatch(r"\d+(-\d+)?", fields[1]):
            sys.exit(f"{path}:{number}: expected FILE LINES REASON: {line}")
        rows.append((fields[0], fields[1], fields[2]))
    return rows


def pragma_exclusions(root):
    """coverage_off regions written in the RTL, with the comment on the line above as the reason."""
    rows = []
    for path in sorted(Path(root, "rtl").rglob("*.sv")):
        if "sva" in path.relative_to(root).parts:
            continue
        lines = path.read_text().splitlines()
        start = None
        for index, line in enumerate(lines):
            if re.search(r"verilator\s+coverage_off", line):
                start = index
            elif start is not None and re.search(r"verilator\s+coverage_on", line):
                reason = lines[start - 1].strip().lstrip("/ ") if start > 0 else ""
                rows.append((str(path.relative_to(root)), f"{start + 1}-{index + 1}", reason or "no reason given"))
                start = None
    return rows


def replace_if_changed(new, old):
    if Path(old).is_file() and Path(old).read_text() == Path(new).read_text():
        Path(new).unlink()
    else:
        Path(new).replace(old)


def timed_processes_only(path):
    """True when every function of a C++ file is a timed process of the testbench or a DPI wrapper.

    Code outside a recognised definition (an indented line, a brace) keeps the
    file on the fast list, so that a signature the pattern misses never moves
    the design's evaluation to -O0.
    """
    timed = False
    function = None
    with open(path, errors="replace") as source:
        for line in source:
            if function is None:
                match = DEFINITION.match(line)
                if match:
                    function = match.group(1)
                    if not SLOW_FUNCTION.search(function):
                        return False
                    timed = timed or "__Vdpiimwrap" not in function
                elif line.strip() and (line[:1].isspace() or ("{" in line and not line.startswith(("#", "//")))):
                    return False
            elif line.startswith("}"):
                function = None
    return timed


def class_list(text, name, classes):
    block = re.search(rf"^{name} \+= \\\n((?:[ \t]+\S+ \\\n)*)", text, re.MULTILINE)
    if not block:
        raise RuntimeError(f"no {name} list in {classes}")
    return [word for word in block.group(1).split() if word != "\\"]


def class_lists(obj, top):
    """The fast and slow class lists of a build, the testbench's timed processes moved to the slow one."""
    classes = Path(obj, f"V{top}_classes.mk")
    text = classes.read_text(errors="replace")
    fast = class_list(text, "VM_CLASSES_FAST", classes)
    slow = class_list(text, "VM_CLASSES_SLOW", classes)
    if not fast:
        raise RuntimeError(f"empty fast class list in {classes}")
    moved = [name for name in fast if timed_processes_only(Path(obj, name + ".cpp"))]
    if top == "tb_top" and not moved:
        raise RuntimeError(f"no file of timed processes found in {classes}")
    kept = [name for name in fast if name not in moved]
    return kept, moved + slow, len(moved)


def write_config(path):
    lines = [
        "`verilator_config",
        "// the testbench, the memory models and the checkers are not measured",
        'coverage_off -file "*/dv/*"',
        'coverage_off -file "*/syn/*"',
        'coverage_off -file "*/rtl/sva/*"',
    ]
    Path(str(path) + ".new").write_text("\n".join(lines) + "\n")
    replace_if_changed(str(path) + ".new", path)


# CPU seconds of the commands of the run by kind, from each command's own resource usage
cpu_seconds = defaultdict(float)
cpu_lock = threading.Lock()


def run_logged(command, cwd, log_path, timeout, kind, environment=None):
    """The exit status of a command (None past the timeout), its CPU seconds, counted under kind, and its peak memory."""
    with open(log_path, "w") as out:
        out.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        out.flush()
        process = subprocess.Popen(
            command, cwd=cwd, env=environment, stdout=out, stderr=subprocess.STDOUT, start_new_session=True
        )
        deadline = time.monotonic() + timeout
        status = None
        while True:
            pid, wait_status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                status = os.waitstatus_to_exitcode(wait_status)
                break
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, _, usage = os.wait4(process.pid, 0)
                break
            time.sleep(0.2)
        process.returncode = -1 if status is None else status
        cpu = usage.ru_utime + usage.ru_stime
        with cpu_lock:
            cpu_seconds[kind] += cpu
        return status, cpu, usage.ru_maxrss * 1024


def judge(name, status, log_path, data, elapsed, timeout):
    """The verdict of one run, by the rules of the test runner, with coverage data required."""
    if not log_path.is_file():
        return "fail", "no log", elapsed
    text = log_path.read_text(errors="replace")
    pass_line = re.search(rf"(^|\s)PASS {re.escape(name)}(:|\s|$)", text, re.MULTILINE)
    fail_match = FAIL_PATTERN.search(text.split("\n", 1)[-1])
    if status is None:
        return "fail", f"timeout after {timeout} s", elapsed
    if status != 0:
        return "fail", f"exit status {status}", elapsed
    if fail_match:
        return "fail", f"log contains '{fail_match.group(0)}'", elapsed
    if not pass_line:
        return "fail", f"no 'PASS {name}' line", elapsed
    if not data.is_file():
        return "fail", "no coverage data written", elapsed
    return "pass", "", elapsed


def available_memory():
    with open("/proc/meminfo") as meminfo:
        for line in meminfo:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) * 1024
    sys.exit("no MemAvailable line in /proc/meminfo")


class FrontEndGate:
    """Runs the named builds' Verilator front ends in the given order, as many at once as memory holds."""

    def __init__(self, order, slots):
        self.order = list(order)
        self.slots = max(1, slots)
        self.running = 0
        self.condition = threading.Condition()

    def acquire(self, key):
        if key not in self.order:
            return False
        with self.condition:
            self.condition.wait_for(lambda: self.order[0] == key and self.running < self.slots)
            self.order.pop(0)
            self.running += 1
            self.condition.notify_all()
        return True

    def drop(self, key):
        with self.condition:
            if key in self.order:
                self.order.remove(key)
            self.condition.notify_all()

    def release(self):
        with self.condition:
            self.running -= 1
            self.condition.notify_all()


class Runner:
    def __init__(self, args, tests, config, gate=None, unit_slots=1, top_order=(), top_slots=1):
        self.args = args
        self.tests = tests
        self.config = config
        self.gate = gate or FrontEndGate([], 1)
        self.unit_slots = threading.Semaphore(max(1, unit_slots))
        self.build_cpu = {}
        self.build_notes = {}
        self.test_cpu = {}
        self.top_slots = FrontEndGate(top_order, top_slots)
        self.results = {}
        self.build_status = {}
        self.lock = threading.Lock()

    def compile(self, key, top, file_list, threads, seed=None):
        build_dir = Path(self.args.build, "builds", key).resolve()
        build_dir.mkdir(parents=True, exist_ok=True)
        source = Path(self.args.root, file_list)
        if not source.is_file():
            self.gate.drop(key)
            return False, "missing file list", 0.0
        # rewritten only when changed, so that Verilator can skip an identical front end
        resolved = build_dir / "files.f.new"
        resolve_file_list(source, self.args.root, resolved)
        replace_if_changed(resolved, build_dir / "files.f")
        verilate = (
            ["verilator"]
            + VERILATE_OPTIONS
            + (TOP_LEVEL_OPTIONS if top == "tb_top" else UNIT_OPTIONS)
            + [str(self.config), "--top-module", top, "-f", str(build_dir / "files.f")]
            + ["-Mdir", "obj", "-o", "sim"]
        )
        gated = self.gate.acquire(key)
        start = time.monotonic()
        try:
            status, cpu, peak = run_logged(verilate, build_dir, build_dir / "build.log", self.args.compile_timeout,
                                           "front end")
        finally:
            if gated:
                self.gate.release()
        if status == 0:
            if seed:
                self.copy_runtime(seed, build_dir / "obj")
            try:
                fast, slow, moved = class_lists(build_dir / "obj", top)
            except (OSError, RuntimeError, UnicodeError) as error:
                self.build_cpu[key] = cpu
                return False, f"class lists not read: {error}", time.monotonic() - start
            self.build_notes[key] = (
                f", front end peak {peak / 2**20:,.0f} MB, {moved} of {len(fast) + moved} fast C++ files at -O0"
            )
            remaining = max(1, self.args.compile_timeout - int(time.monotonic() - start))
            make = (
                ["make", "-C", "obj", "-f", f"V{top}.mk", "-j", str(threads)]
                + MAKE_VARIABLES
                + ["VM_CLASSES_FAST=" + " ".join(fast), "VM_CLASSES_SLOW=" + " ".join(slow)]
            )
            status, make_cpu, _ = run_logged(make, build_dir, build_dir / "make.log", remaining, "C++ compile")
            cpu += make_cpu
        self.build_cpu[key] = cpu
        elapsed = time.monotonic() - start
        if status is None:
            return False, f"compile timeout after {self.args.compile_timeout} s", elapsed
        if status != 0 or not (build_dir / "obj" / "sim").is_file():
            return False, f"compile exit status {status}", elapsed
        return True, "", elapsed

    def copy_runtime(self, seed, destination):
        """The Verilator runtime objects of a finished build, copied with new dates so that make keeps them."""
        if not self.build_status.get(seed, (False,))[0]:
            return
        for path in sorted(Path(self.args.build, "builds", seed, "obj").glob("verilated*.[od]")):
            shutil.copyfile(path, destination / path.name)

    def run_test(self, key, test):
        name, _, _, seed, plusargs = test
        test_dir = Path(self.args.build, "tests", name).resolve()
        test_dir.mkdir(parents=True, exist_ok=True)
        data = test_dir / "coverage.dat"
        if data.exists():
            data.unlink()
        simulator = Path(self.args.build, "builds", key, "obj", "sim").resolve()
        command = [
            str(simulator),
            f"+verilator+seed+{seed}",
            "+verilator+rand+reset+2",
            f"+verilator+coverage+file+{data}",
        ] + plusargs
        log_path = test_dir / "sim.log"
        start = time.monotonic()
        status, self.test_cpu[name], _ = run_logged(command, test_dir, log_path, self.args.timeout, "test run")
        elapsed = time.monotonic() - start
        return judge(name, status, log_path, data, elapsed, self.args.timeout)


    def build_and_run(self, key, top, file_list, members, threads, pool, seed=None, unit=False):
        if unit:
            with self.unit_slots:
                ok, reason, elapsed = self.compile(key, top, file_list, threads, seed)
        else:
            slotted = self.top_slots.acquire(key)
            try:
                ok, reason, elapsed = self.compile(key, top, file_list, threads, seed)
            finally:
                if slotted:
                    self.top_slots.release()
        self.build_status[key] = (ok, reason, elapsed)
        log(f"build {key}: {'ok' if ok else 'FAILED ' + reason} ({elapsed:.0f} s, cpu {self.build_cpu.get(key, 0):.0f} s{self.build_notes.get(key, '')})")
        futures = []
        for test in sorted(members, key=lambda test: estimated_cost(test, self.args.root), reverse=True):
            if not ok:
                self.results[test[0]] = ("fail", f"build failed: {reason}", 0.0)
                continue
            futures.append((test, pool.submit(self.run_test, key, test)))
        for test, future in futures:
            status, why, seconds = future.result()
            self.results[test[0]] = (status, why, seconds)
            log(f"{test[0]}: {status} {why}".rstrip() + f" ({seconds:.0f} s, cpu {self.test_cpu.get(test[0], 0):.0f} s)")


def excluded(line, exclusions):
    fields = re.search(r"\x01f\x02([^\x01']*)\x01l\x02(\d+)", line)
    if not fields:
        return False
    for file_name, span, _ in exclusions:
        first, _, last = span.partition("-")
        if fields.group(1).endswith("/" + file_name) and int(first) <= int(fields.group(2)) <= int(last or first):
            return True
    return False


def module_scoped(source, destination, exclusions):
    """A copy of one run's points keyed by the source module alone.

    A point's key names the first instance and the parameter set of its module
    (pcs_accum__C3 for channel 3), which differ between the unit testbenches and
    the top. Keying it by the module lets verilator_coverage merge one RTL point
    over every parameter set and build into one point, so a line counts once.
    """
    lines = []
    for line in Path(source).read_text(errors="replace").splitlines():
        if excluded(line, exclusions):
            continue
        page = re.search(r"\x01page\x02(v_\w+)/([^\x01']+)", line)
        if page:
            module = re.sub(r"__.*$", "", page.group(2))
            line = line.replace(page.group(0), f"\x01page\x02{page.group(1)}/{module}")
            line = re.sub(r"\x01h\x02[^\x01']*", "\x01h\x02" + module, line)
        lines.append(line)
    Path(destination).write_text("\n".join(lines) + "\n")
    return destination


def parse_points(path):
    """Merged points keyed without the instance, so one RTL line counts once over every build."""
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in Path(path).read_text(errors="replace").splitlines():
        match = pattern.match(line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            field, _, value = item.partition("\x02")
            fields[field] = value
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
            continue
        key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""), fields.get("S", ""))
        points[key] += int(match.group(2))
    return points


def line_ranges(numbers):
    ranges = []
    for number in sorted(set(numbers)):
        if ranges and number <= ranges[-1][1] + 3:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ranges


def report_coverage(points, root, target):
    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "missed": []})
    for (file_name, line, _, kind, what, span), count in points.items():
        path = Path(file_name)
        try:
            name = str(path.resolve().relative_to(root))
        except ValueError:
            name = file_name
        if not name.startswith("rtl/") or name.startswith("rtl/sva/"):
            continue
        entry = files[name]
        entry[kind][1] += 1
        if count:
            entry[kind][0] += 1
        else:
            numbers = [int(number) for number in re.findall(r"\d+", span)] or [line]
            first, last = min(numbers), max(numbers)
            entry["missed"].append((first, last, kind, what))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    width = max([len(name) for name in files] + [4])
    log("")
    log(f"{'file':<{width}}  {'line points':>15}  {'branch points':>15}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for name in sorted(files):
        entry = files[name]
        cells = []
        for kind in ("line", "branch"):
            hit, total = entry[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%" if total else f"{'-':>15}")
        log(f"{name:<{width}}  {cells[0]:>15}  {cells[1]:>15}")
    cells = [f"{totals[kind][0]:>5}/{totals[kind][1]:<5} {percent(*totals[kind]):5.1f}%" for kind in ("line", "branch")]
    log(f"{'total':<{width}}  {cells[0]:>15}  {cells[1]:>15}")

    log("")
    log("largest uncovered areas (file, lines, missed points):")
    areas = []
    for name, entry in files.items():
        numbers = []
        for first, last, _, _ in entry["missed"]:
            numbers.extend(range(first, last + 1))
        for first, last in line_ranges(numbers):
            missed = sum(1 for point in entry["missed"] if first <= point[0] <= last)
            areas.append((missed, name, first, last))
    for missed, name, first, last in sorted(areas, reverse=True)[:25]:
        log(f"  {name}:{first}-{last}  {missed} points")

    line_percent = percent(*totals["line"])
    branch_percent = percent(*totals["branch"])
    return totals, line_percent >= target and branch_percent >= target and totals["line"][1] > 0


def report_cover_points(doc, build):
    text = Path(doc).read_text()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n-+\n|\Z)", text, re.MULTILINE | re.DOTALL)
    if not section:
        log(f"no 'Cover points' section in {doc}")
        return False
    rows = re.findall(r"^\s*\* - (.+?)\n\s+- (.+?)$", section.group(1), re.MULTILINE)
    rows = [row for row in rows if row[0].strip() != "point"]
    if not rows:
        log("no rows in the cover point table")
        return False
    log("")
    log("cover points (count found in the test log):")
    every = True
    for point, named in rows:
        patterns = [(test, regex) for prefix, test, regex in COVER_COUNTS if point.startswith(prefix)]
        counts = []
        for test, regex in patterns:
            log_path = Path(build, "tests", test, "sim.log")
            values = []
            if log_path.is_file():
                values = re.findall(regex, log_path.read_text(errors="replace"), re.MULTILINE)
            if values and all(value.isdigit() for value in values):
                counts.append(f"{test} {sum(int(value) for value in values)}")
            elif values:
                counts.append(f"{test} {len(values)} seen")
            else:
                counts.append(f"{test} not counted")
        hit = bool(counts) and all("not counted" not in count and not count.endswith(" 0") for count in counts)
        every = every and hit
        log(f"  {'hit ' if hit else 'MISS'}  {point}: {'; '.join(counts) if counts else 'no count defined'}")
    return every


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--doc", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--compile-timeout", type=int, default=3600)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--tests", default="", help="comma-separated subset")
    parser.add_argument("--report-only", action="store_true", help="report on the results already in the build folder")
    args = parser.parse_args()
    args.root = str(Path(args.root).resolve())
    args.build = str(Path(args.build).resolve())
    started = time.monotonic()

    tests = [(f[0], f[1], f[2], f[3], f[4:]) for f in read_list(args.list, 4)]
    if args.tests:
        wanted = set(word for word in args.tests.split(",") if word)
        unknown = wanted - {test[0] for test in tests}
        if unknown:
            sys.exit(f"not in {args.list}: {', '.join(sorted(unknown))}")
        tests = [test for test in tests if test[0] in wanted]
    known = {}
    if Path(args.known).is_file():
        known = {fields[0]: " ".join(fields[1:]) for fields in read_list(args.known, 2)}

    # listed exclusions drop their points before the merge, pragmas drop them at compile time
    listed = read_exclusions(args.exclusions)
    exclusions = listed + pragma_exclusions(args.root)
    Path(args.build).mkdir(parents=True, exist_ok=True)
    config = Path(args.build, "coverage.vlt")
    write_config(config)

    groups = {}
    for test in tests:
        groups.setdefault(build_key(test[1], test[2]), (test[1], test[2], []))[2].append(test)

    # top-level front ends one after another unless memory holds more, the build of the longest test first
    def longest_watchdog(item):
        return max(int(next((word.split("=", 1)[1] for word in test[4] if word.startswith("+watchdog=")), 0))
                   for test in item[1][2])

    top_level = sorted((item for item in groups.items() if item[1][0] == "tb_top"), key=longest_watchdog, reverse=True)
    slots = available_memory() // FRONT_END_BYTES
    log(f"top-level front ends: {max(1, slots)} at once, in the order {', '.join(key for key, _ in top_level)}")
    # the heavy builds compile one at a time for every four jobs, in the order of the front ends
    # and the register testbenches last, so that on few cores the build of the longest test is
    # not held up by the others; unit builds compile at most half the jobs at once beside them
    heavy = [item for item in groups.items() if item[1][0] in ("tb_top", "tb_regs")]
    heavy_order = [key for key, _ in top_level] + sorted(key for key, _ in heavy if key not in dict(top_level))
    runner = Runner(args, tests, config, FrontEndGate([key for key, _ in top_level], slots),
                    unit_slots=args.jobs // 2, top_order=heavy_order, top_slots=args.jobs // 4)
    if not args.report_only:
        # the top-level builds take longest, so they start first; the unit builds wait for
        # the unit build of the shortest file list and copy its Verilator runtime objects,
        # because compiling the runtime takes a minute of CPU in every build and is the same in each
        def list_length(item):
            source = Path(args.root, item[1][1])
            return (len(expand_file_list(source, args.root)) if source.is_file() else 0, item[0])

        light = sorted((item for item in groups.items() if item not in heavy), key=list_length)
        # the 16-channel top-level build is the longest path of the run, so the heavy builds
        # may take every core and the unit builds two each
        heavy_threads = max(2, args.jobs)
        threads = 2
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as test_pool:
            with concurrent.futures.ThreadPoolExecutor(max_workers=len(groups)) as build_pool:
                # a heavy build takes the runtime objects too when the seed build is done by the end
                # of its front end
                seed_key = light[0][0] if light else None
                futures = [
                    build_pool.submit(runner.build_and_run, key, *groups[key], heavy_threads, test_pool, seed_key)
                    for key in heavy_order
                ]
                if light:
                    seed, (top, file_list, members) = light[0]
                    runner.build_and_run(seed, top, file_list, members, threads, test_pool)
                    # the builds with the most test cycles compile first
                    rest = sorted(light[1:], key=lambda item: -sum(estimated_cost(test, args.root) for test in item[1][2]))
                    for key, (top, file_list, members) in rest:
                        futures.append(
                            build_pool.submit(
                                runner.build_and_run, key, top, file_list, members, threads, test_pool, seed, True
                            )
                        )
                for future in futures:
                    future.result()
    else:
        # the exit status is not kept, so a run without its PASS line or its data fails
        for test in tests:
            test_dir = Path(args.build, "tests", test[0])
            runner.results[test[0]] = judge(test[0], 0, test_dir / "sim.log", test_dir / "coverage.dat", 0.0, args.timeout)

    # merge the passing runs
    inputs = []
    for test in tests:
        if runner.results[test[0]][0] == "pass":
            source = Path(args.build, "tests", test[0], "coverage.dat")
            inputs.append(str(module_scoped(source, source.with_name("coverage_module.dat"), listed)))
    merged = Path(args.build, "merged.dat")
    summary = ""
    if inputs:
        if merged.exists():
            merged.unlink()
        subprocess.call(["verilator_coverage", "--write", str(merged)] + inputs)
        annotate = Path(args.build, "annotated")
        shutil.rmtree(annotate, ignore_errors=True)
        summary = subprocess.run(
            ["verilator_coverage", "--annotate", str(annotate), "--annotate-min", "1", str(merged)],
            capture_output=True,
            text=True,
        ).stdout
    if not merged.is_file():
        log("coverage: merge failed or no test passed")
        return 1

    log("")
    log(f"{'test':<22}  {'result':<11}  {'seconds':>7}  note")
    failed = 0
    for test in tests:
        name = test[0]
        result, reason, seconds = runner.results[name]
        label = result
        if result != "pass":
            if name in known:
                label = "known issue"
                reason = f"{reason}; {known[name]}"
            else:
                label = "FAILED"
                failed += 1
        log(f"{name:<22}  {label:<11}  {seconds:7.1f}  {reason}")
    for key, (ok, reason, seconds) in sorted(runner.build_status.items()):
        log(f"build {key:<40} {'ok' if ok else 'FAILED'} {seconds:6.0f} s {reason}")

    log("")
    # listed rows name lines by number, so each shows its first line to reveal a shifted row
    log("exclusions:")
    exclusions_valid = True
    for file_name, span, reason in exclusions:
        log(f"  {file_name}:{span}  {reason}")
        path = Path(args.root, file_name)
        first, _, last = span.partition("-")
        lines = path.read_text().splitlines() if path.is_file() else []
        if int(last or first) > len(lines):
            log(f"    the file has no line {last or first}")
            exclusions_valid = False
        else:
            log(f"    {int(first)}: {lines[int(first) - 1].strip()}")
    if not exclusions:
        log("  none")

    totals, met = report_coverage(parse_points(merged), args.root, args.target)
    log("")
    log("verilator_coverage summary of the merged points:")
    consistent = True
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)", summary, re.MULTILINE)
        if not match:
            log(f"  no {kind} figure in the verilator_coverage summary")
            consistent = False
            continue
        log(f"  {kind}: {match.group(1)}% ({match.group(2)}/{match.group(3)})")
        if (int(match.group(2)), int(match.group(3))) != tuple(totals[kind]):
            log(f"  the per-file {kind} total {totals[kind][0]}/{totals[kind][1]} differs from it")
            consistent = False
    met = met and consistent
    points_hit = report_cover_points(args.doc, args.build)

    log("")
    log(f"line coverage {100.0 * totals['line'][0] / max(1, totals['line'][1]):.1f}%, "
        f"branch coverage {100.0 * totals['branch'][0] / max(1, totals['branch'][1]):.1f}%, target {args.target:.0f}% each")
    log(f"{failed} tests failed outside the known issues; run time {time.monotonic() - started:.0f} s")
    log("cpu time: " + ", ".join(f"{kind} {seconds:.0f} s" for kind, seconds in sorted(cpu_seconds.items()))
        + f", total {sum(cpu_seconds.values()):.0f} s")
    verdict = met and points_hit and exclusions_valid and failed == 0
    log(f"coverage: {'PASS' if verdict else 'FAIL'}")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
