#!/usr/bin/env python3
"""Summary of a synthesis run: cells, macros and area from the Yosys
statistics, and the timing figures and worst paths from syn/sta.tcl.
Exits non-zero when a section is missing or a line does not parse."""

import re
import sys

CELL_LINE = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)$")
CELLS_LINE = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+cells$")
AREA_LINE = re.compile(r"^\s*Chip area for module '\\?(\S+)': ([\d.]+)$")
FIGURE_LINE = re.compile(r"^(\w+) (-?[\d.]+)$")
PATH_LINE = re.compile(r"^\s*(-?[\d.]+)\s+(-?[\d.]+)\s+(\d+)\s+(\d+)\s+(\S+) -> (\S+)$")
TIMING_KEYS = ["clock_period_ps", "wns_ps", "worst_slack_ps", "tns_ps", "violating_endpoints",
               "hold_worst_slack_ps", "hold_violating_endpoints"]


def fail(message):
    print(f"read_reports: {message}", file=sys.stderr)
    sys.exit(1)


def read_stat(path, top):
    with open(path) as stat_file:
        lines = stat_file.read().splitlines()
    try:
        first = lines.index(f"=== {top} ===")
    except ValueError:
        fail(f"{path}: no statistics of module {top}")

    cells = None
    kinds = {}
    area = None
    in_cells = False
    for line in lines[first + 1:]:
        if line.startswith("==="):
            break
        match = CELLS_LINE.match(line)
        if match:
            cells = int(match.group(1))
            in_cells = True
            continue
        if in_cells:
            match = CELL_LINE.match(line)
            if match:
                kinds[match.group(3)] = int(match.group(1))
                continue
            if line.strip():
                fail(f"{path}: unparsed line in the cell list: {line!r}")
            in_cells = False
            continue
        match = AREA_LINE.match(line)
        if match:
            area = float(match.group(2))
    if cells is None or not kinds:
        fail(f"{path}: no cell list")
    if area is None:
        fail(f"{path}: no chip area")
    if sum(kinds.values()) != cells:
        fail(f"{path}: cell kinds add up to {sum(kinds.values())}, not {cells}")
    return cells, kinds, area


def read_timing(path):
    sections = {}
    name = None
    with open(path) as timing_file:
        for line in timing_file.read().splitlines():
            if line.startswith("== "):
                name = line[3:]
                sections[name] = []
            elif name is None:
                fail(f"{path}: text before the first section: {line!r}")
            else:
                sections[name].append(line)
    for section in ["timing", "worst paths", "worst path per unit", "end"]:
        if section not in sections:
            fail(f"{path}: no section '{section}'")

    figures = {}
    for line in sections["timing"]:
        match = FIGURE_LINE.match(line)
        if not match:
            fail(f"{path}: unparsed timing line: {line!r}")
        figures[match.group(1)] = float(match.group(2))
    for key in TIMING_KEYS:
        if key not in figures:
            fail(f"{path}: no figure {key}")

    paths = {}
    for section in ["worst paths", "worst path per unit"]:
        rows = []
        for line in sections[section][1:]:
            match = PATH_LINE.match(line)
            if not match:
                fail(f"{path}: unparsed path line: {line!r}")
            rows.append(line.strip())
        if not rows:
            fail(f"{path}: section '{section}' lists no path")
        paths[section] = rows
    return figures, paths


def main():
    if len(sys.argv) != 4:
        fail("usage: read_reports.py TOP SYNTH_STAT TIMING_REPORT")
    top, stat_path, timing_path = sys.argv[1:]
    try:
        cells, kinds, area = read_stat(stat_path, top)
        figures, paths = read_timing(timing_path)
    except OSError as error:
        fail(str(error))

    macros = {kind: count for kind, count in kinds.items() if kind.startswith("fake")}
    flops = sum(count for kind, count in kinds.items() if kind.startswith("DFF"))
    print(f"cells {cells} (standard cells {cells - sum(macros.values())}, flops {flops})")
    print(f"macros {sum(macros.values())}")
    for kind, count in sorted(macros.items()):
        print(f"  {count:6d} {kind}")
    print(f"area_um2 {area:.1f}")
    for key in TIMING_KEYS:
        print(f"{key} {figures[key]:g}")
    for section, rows in paths.items():
        print(f"{section}:")
        print("     slack    arrival levels fanout  start -> end")
        for row in rows:
            print(f"  {row}")


if __name__ == "__main__":
    main()
