#!/usr/bin/env python3
"""Print the figures of the layout build as a table and judge them.

Usage: report.py BUILD_DIR

Exits 1 on a missing report, a line it cannot parse, or a figure that misses its criterion.
"""

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "pcs_mbist"
CORNERS = ("WC", "BC")
LINE = re.compile(r"^([a-z_A-Z0-9]+) (-?[0-9]+(?:\.[0-9]+)?|[a-z_0-9]+)$")


class ReportError(Exception):
    pass


def read_figures(path):
    """Name and value of every line of a figures file."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        figures[match.group(1)] = match.group(2)
    return figures


def read_metric(path, key):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: cannot parse: {error}") from error
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def number(figures, name, source):
    if name not in figures:
        raise ReportError(f"{source}: no {name}")
    try:
        return float(figures[name])
    except ValueError as error:
        raise ReportError(f"{source}: {name} is not a number: {figures[name]}") from error


def main():
    if len(sys.argv) != 2:
        print(__doc__.strip())
        return 1
    build = Path(sys.argv[1])
    base = Path(PLATFORM, DESIGN, "base")
    synth_path = build / "syn" / "summary.txt"
    figures_path = build / "flow" / "reports" / base / "6_figures.txt"
    route_path = build / "flow" / "logs" / base / "5_2_route.json"
    verdict_path = build / "eq" / "verdict.txt"
    assumes_path = build / "eq" / "assumes.txt"

    # rows of figure, value, criterion and whether it is met (None where there is no criterion)
    rows = []
    errors = []
    assumptions = []

    def synthesis():
        synth = read_figures(synth_path)
        rows.append(("synthesis cells", f"{number(synth, 'cells', synth_path):.0f}", "", None))
        rows.append(("synthesis area (um2)", f"{number(synth, 'area', synth_path):.1f}", "", None))

    def layout():
        # every slack must come from the parasitics extracted from the routed layout
        figures = read_figures(figures_path)
        parasitics = figures.get("parasitics")
        rows.append(("parasitics of the slacks", str(parasitics), "extracted", parasitics == "extracted"))
        unannotated = number(figures, "unannotated_drivers", figures_path)
        rows.append(("drivers without extracted wires", f"{unannotated:.0f}", "0", unannotated == 0))
        for name, key in (("layout cells", "cells"), ("macros", "macros")):
            rows.append((name, f"{number(figures, key, figures_path):.0f}", "", None))
        for name, key in (("cell area (um2)", "cell_area_um2"), ("macro area (um2)", "macro_area_um2"),
                          ("core area (um2)", "core_area_um2"), ("utilization (%)", "utilization_percent")):
            rows.append((name, f"{number(figures, key, figures_path):.1f}", "", None))
        for corner in CORNERS:
            for check in ("setup", "hold"):
                slack = number(figures, f"{check}_slack_{corner}", figures_path)
                rows.append((f"worst {check} slack {corner} (ps)", f"{slack:.1f}", ">= 0", slack >= 0))
        unrouted = number(figures, "unrouted_nets", figures_path)
        rows.append(("unrouted nets", f"{unrouted:.0f}", "0", unrouted == 0))

    def route():
        violations = read_metric(route_path, "detailedroute__route__drc_errors")
        if not isinstance(violations, int):
            raise ReportError(f"{route_path}: router violations are not a count: {violations}")
        rows.append(("router DRC violations", str(violations), "0", violations == 0))

    def equivalence():
        verdict = read_figures(verdict_path)
        if "equivalence" not in verdict:
            raise ReportError(f"{verdict_path}: no equivalence verdict")
        rows.append(("equivalence, routed netlist to RTL", verdict["equivalence"], "proved",
                     verdict["equivalence"] == "proved"))
        # a pass says only as much as what it stands on, so that list goes with it
        if verdict["equivalence"] == "proved":
            if not assumes_path.is_file():
                raise ReportError(f"missing report {assumes_path}")
            assumptions.extend(line for line in assumes_path.read_text().splitlines() if line.strip())

    # every section is read, so that a missing report does not hide the others
    for section in (synthesis, layout, route, equivalence):
        try:
            section()
        except ReportError as error:
            errors.append(str(error))

    if not rows:
        for error in errors:
            print(f"report: {error}")
        return 1
    width = max(len(row[0]) for row in rows)
    print(f"{'figure':{width}}  {'value':>12}  {'criterion':>9}  result")
    for name, value, criterion, met in rows:
        result = "" if met is None else ("met" if met else "MISSED")
        print(f"{name:{width}}  {value:>12}  {criterion:>9}  {result}")
    for assumption in assumptions:
        print(f"equivalence stands on: {assumption}")
    for error in errors:
        print(f"report: {error}")
    missed = [row[0] for row in rows if row[3] is False]
    if missed:
        print(f"layout: FAILED, missed: {', '.join(missed)}")
    if missed or errors:
        return 1
    print("layout: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
