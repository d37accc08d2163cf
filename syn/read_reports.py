#!/usr/bin/env python3
"""Summary of a synthesis run: cells, macros and area from the Yosys
statistics of the top and of every unit built alone, and the timing figures
and worst paths from syn/sta.tcl. With --layout, the summary of a layout run:
cells, nets and router DRC from syn/pnr_check.tcl and the timing at each
corner. Exits non-zero when a file or a section is missing, a line does not
parse, or a slack is negative."""

import os
import re
import sys

NUMBER = r"[\d.]+(?:[eE][-+]?\d+)?"
CELL_LINE = re.compile(rf"^\s*(\d+)\s+({NUMBER}|-)\s+(\S+)$")
CELLS_LINE = re.compile(rf"^\s*(\d+)\s+({NUMBER}\s+)?cells$")
AREA_LINE = re.compile(rf"^\s*Chip area for (?:top )?module '\\?(\S+)': ({NUMBER})$")
FIGURE_LINE = re.compile(r"^(\w+) (-?[\d.]+)$")
PATH_LINE = re.compile(r"^\s*(-?[\d.]+)\s+(-?[\d.]+)\s+(\d+)\s+(\d+)\s+(\S+) -> (\S+)$")
FAILING_LINE = re.compile(r"^\s*(\d+) (\S+)$")
LIMITED_SECTION = "worst path per unit below the fanout limit"
MACRO_SECTION = "macro inputs"
MACRO_NETS_SECTION = "macro input nets over the limit or not from a flop"
MACRO_NET_LINE = re.compile(r"^\s*(\d+) (flop|port|logic)\s+(\S+ -> \S+)$")
ELAPSED_LINE = re.compile(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec\. CPU time: user ([\d.]+) sys ([\d.]+)")
MACRO_KEYS = ["macro_fanout_limit", "macro_input_pins", "macro_driver_nets",
              "macro_widest_net_pins", "macro_nets_over_limit", "macro_unregistered_nets"]
LAYOUT_KEYS = ["cells", "standard_cells", "macros", "signal_nets", "routed_nets", "unrouted_nets",
               "drc_violations"]
TIMING_KEYS = ["clock_period_ps", "wns_ps", "worst_slack_ps", "tns_ps", "violating_endpoints",
               "hold_worst_slack_ps", "hold_violating_endpoints"]


def fail(message):
    print(f"read_reports: {message}", file=sys.stderr)
    sys.exit(1)


def read_stat(path, top):
    """Cells by kind and the area of the top. A hierarchical run has a
    design hierarchy section with the totals, a flat one only the top."""
    with open(path) as stat_file:
        lines = stat_file.read().splitlines()
    header = "=== design hierarchy ===" if "=== design hierarchy ===" in lines else f"=== {top} ==="
    try:
        first = lines.index(header)
    except ValueError:
        fail(f"{path}: no statistics of module {top}")
    modules = {line[4:-4] for line in lines if line.startswith("=== ")}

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
                name = match.group(3)
                if name != "submodules" and name not in modules:
                    kinds[name] = kinds.get(name, 0) + int(match.group(1))
                continue
            if line.strip():
                fail(f"{path}: unparsed line in the cell list: {line!r}")
            in_cells = False
            continue
        match = AREA_LINE.match(line)
        if match and match.group(1) == top:
            area = float(match.group(2))
    if cells is None or not kinds:
        fail(f"{path}: no cell list")
    if area is None:
        fail(f"{path}: no chip area of {top}")
    if sum(kinds.values()) != cells:
        fail(f"{path}: cell kinds add up to {sum(kinds.values())}, not {cells}")
    return cells, kinds, area


def read_yosys_time(stat_path):
    """Wall and CPU seconds of the Yosys run that wrote a statistics file,
    from the flow's last line of its log."""
    log_path = os.path.join(os.path.dirname(stat_path.replace("/reports/", "/logs/")),
                            "1_2_yosys.log")
    with open(log_path) as log_file:
        matches = [ELAPSED_LINE.match(line) for line in log_file.read().splitlines()]
    matches = [match for match in matches if match]
    if not matches:
        fail(f"{log_path}: no elapsed time line")
    wall = 0.0
    for part in matches[-1].group(1).split(":"):
        wall = wall * 60 + float(part)
    return wall, float(matches[-1].group(2)) + float(matches[-1].group(3))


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
    limited = [name for name in sections if name.startswith(LIMITED_SECTION)]
    if len(limited) != 1:
        fail(f"{path}: no section '{LIMITED_SECTION} N'")
    for section in ["timing", "checks", "worst paths", "worst path per unit",
                    "failing endpoints per unit",
                    MACRO_SECTION, MACRO_NETS_SECTION, "end"]:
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
    for line in sections["checks"]:
        match = FIGURE_LINE.match(line)
        if not match:
            fail(f"{path}: unparsed check line: {line!r}")
        figures[match.group(1)] = float(match.group(2))
    if "recovery_removal_checked" not in figures:
        fail(f"{path}: no figure recovery_removal_checked")

    paths = {}
    for section in ["worst paths", "worst path per unit", limited[0]]:
        rows = []
        for line in sections[section][1:]:
            match = PATH_LINE.match(line)
            if not match:
                fail(f"{path}: unparsed path line: {line!r}")
            rows.append(line.rstrip())
        if not rows:
            fail(f"{path}: section '{section}' lists no path")
        paths[section] = rows

    failing = {}
    for line in sections["failing endpoints per unit"][1:]:
        match = FAILING_LINE.match(line)
        if not match:
            fail(f"{path}: unparsed failing endpoint line: {line!r}")
        failing[match.group(2)] = int(match.group(1))
    if sum(failing.values()) != figures["violating_endpoints"]:
        fail(f"{path}: failing endpoints per unit add up to {sum(failing.values())}, "
             f"not {figures['violating_endpoints']:g}")

    macro = {}
    for line in sections[MACRO_SECTION]:
        match = FIGURE_LINE.match(line)
        if not match:
            fail(f"{path}: unparsed macro line: {line!r}")
        macro[match.group(1)] = int(match.group(2))
    for key in MACRO_KEYS:
        if key not in macro:
            fail(f"{path}: no figure {key}")
    macro_nets = []
    for line in sections[MACRO_NETS_SECTION][1:]:
        match = MACRO_NET_LINE.match(line)
        if not match:
            fail(f"{path}: unparsed macro net line: {line!r}")
        macro_nets.append((int(match.group(1)), match.group(2), match.group(3)))
    listed_over = sum(1 for pins, _, _ in macro_nets if pins > macro["macro_fanout_limit"])
    listed_unregistered = sum(1 for _, source, _ in macro_nets if source != "flop")
    if (listed_over, listed_unregistered) != (macro["macro_nets_over_limit"],
                                              macro["macro_unregistered_nets"]):
        fail(f"{path}: macro nets listed do not match the counts")
    return figures, paths, failing, macro, macro_nets


def slack_misses(figures):
    """Negative worst slacks of a timing report, by kind of check"""
    return [f"{key} {value:g}" for key, value in figures.items()
            if key.endswith("worst_slack_ps") and value < 0]


def check_lines(figures):
    return [f"{key} {figures[key]:g}" for key in sorted(figures)
            if key.endswith(("_worst_slack_ps", "_violating_endpoints"))
            and key not in TIMING_KEYS]


def read_layout(path):
    figures = {}
    with open(path) as layout_file:
        lines = layout_file.read().splitlines()
    if not lines or lines[0] != "== layout" or lines[-1] != "== end":
        fail(f"{path}: not a layout report")
    for line in lines[1:-1]:
        match = FIGURE_LINE.match(line)
        if not match:
            fail(f"{path}: unparsed layout line: {line!r}")
        figures[match.group(1)] = int(float(match.group(2)))
    for key in LAYOUT_KEYS:
        if key not in figures:
            fail(f"{path}: no figure {key}")
    return figures


def layout_main(args):
    """Layout run: the layout report and one timing report per corner. Every
    net must be routed, the router must leave no DRC violation, and every
    check at every corner, recovery and removal included, must have
    non-negative slack."""
    if len(args) < 2 or not all("=" in arg for arg in args[1:]):
        fail("usage: read_reports.py --layout LAYOUT_REPORT CORNER=TIMING_REPORT...")
    try:
        layout = read_layout(args[0])
        corners = [(corner, read_timing(path)[0])
                   for corner, path in (arg.split("=", 1) for arg in args[1:])]
    except OSError as error:
        fail(str(error))

    for key in LAYOUT_KEYS:
        print(f"{key} {layout[key]}")
    misses = []
    if layout["unrouted_nets"]:
        misses.append(f"unrouted_nets {layout['unrouted_nets']}")
    if layout["drc_violations"]:
        misses.append(f"drc_violations {layout['drc_violations']}")
    for corner, figures in corners:
        print(f"corner {corner}:")
        for key in TIMING_KEYS:
            print(f"  {key} {figures[key]:g}")
        for line in check_lines(figures):
            print(f"  {line}")
        if figures["recovery_removal_checked"] != 1:
            misses.append(f"{corner} recovery and removal not checked")
        for kind in ["recovery", "removal"]:
            if f"{kind}_worst_slack_ps" not in figures:
                misses.append(f"{corner} has no {kind} check")
        misses += [f"{corner} {miss}" for miss in slack_misses(figures)]
    for miss in misses:
        print(f"layout fails: {miss}")
    if misses:
        sys.exit(1)


def main():
    if sys.argv[1:2] == ["--layout"]:
        layout_main(sys.argv[2:])
        return
    if len(sys.argv) < 3 or not all("=" in arg for arg in sys.argv[2:]):
        fail("usage: read_reports.py TIMING_REPORT TOP=SYNTH_STAT...")
    timing_path = sys.argv[1]
    cells = 0
    kinds = {}
    area = 0.0
    units = []
    try:
        for arg in sys.argv[2:]:
            top, stat_path = arg.split("=", 1)
            top_cells, top_kinds, top_area = read_stat(stat_path, top)
            units.append((top, top_cells, top_kinds, read_yosys_time(stat_path)))
            cells += top_cells
            area += top_area
            for kind, count in top_kinds.items():
                kinds[kind] = kinds.get(kind, 0) + count
        figures, paths, failing, macro, macro_nets = read_timing(timing_path)
    except OSError as error:
        fail(str(error))

    # A unit is a black box in the statistics of the top
    for arg in sys.argv[2:]:
        top = arg.split("=", 1)[0]
        if top in kinds:
            cells -= kinds.pop(top)

    macros = {kind: count for kind, count in kinds.items() if kind.startswith("fake")}
    flops = sum(count for kind, count in kinds.items() if "DFF" in kind)
    print(f"cells {cells} (standard cells {cells - sum(macros.values())}, flops {flops})")
    print(f"macros {sum(macros.values())}")
    for kind, count in sorted(macros.items()):
        print(f"  {count:6d} {kind}")
    print(f"area_um2 {area:.1f}")
    print("per unit:   cells    flops macros  yosys wall s   cpu s  unit")
    for top, top_cells, top_kinds, (wall, cpu) in units:
        own = {kind: count for kind, count in top_kinds.items()
               if kind not in [name for name, *_ in units]}
        unit_macros = sum(count for kind, count in own.items() if kind.startswith("fake"))
        unit_flops = sum(count for kind, count in own.items() if "DFF" in kind)
        print(f"  {sum(own.values()):12d} {unit_flops:8d} {unit_macros:6d} {wall:13.0f} "
              f"{cpu:7.0f}  {top}")
    for key in TIMING_KEYS:
        print(f"{key} {figures[key]:g}")
    for line in check_lines(figures):
        print(line)
    print("failing endpoints per unit:")
    for unit, count in sorted(failing.items(), key=lambda item: -item[1]):
        print(f"  {count:9d} {unit}")
    print(f"macro input pins {macro['macro_input_pins']} from {macro['macro_driver_nets']} nets, "
          f"widest net {macro['macro_widest_net_pins']} pins")
    print(f"macro input nets over {macro['macro_fanout_limit']} pins: "
          f"{macro['macro_nets_over_limit']}, not from a flop: {macro['macro_unregistered_nets']}")
    for pins, source, driver in macro_nets:
        print(f"  {pins:6d} {source:<6s} {driver}")
    for section, rows in paths.items():
        print(f"{section}:")
        print("     slack    arrival levels fanout  start -> end")
        for row in rows:
            print(row)
    misses = slack_misses(figures)
    for miss in misses:
        print(f"timing fails: {miss}")
    if misses:
        sys.exit(1)


if __name__ == "__main__":
    main()
