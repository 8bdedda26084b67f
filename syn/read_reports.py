#!/usr/bin/env python3
"""Summarize the static timing logs of make synth, one folder per build."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
WORST_PATHS = 10

SECTION = re.compile(r"^=== (.+) ===$")
CELL_LINE = re.compile(r"^(cell|macro) (\S+) (\d+) (\d+\.\d+)$")
GROUP_SLACK = re.compile(r"^(\S+)\s+(-?\d+\.\d+)$")
END_LINE = re.compile(r"^(\S+) \((\S+)\)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")
SLACK_LINE = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")
LIBRARY_NOTE = re.compile(r"^Warning: .*\.lib line \d+, ")


class ReportError(Exception):
    pass


def split_sections(path):
    """Return {name: [lines]} and refuse text outside a section."""
    sections = {}
    current = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.rstrip()
        match = SECTION.match(line)
        if match:
            current = match.group(1)
            if current in sections:
                raise ReportError(f"{path}:{number}: section '{current}' appears twice")
            sections[current] = []
            continue
        if line.startswith("Error"):
            raise ReportError(f"{path}:{number}: {line}")
        if current is None:
            # Library notes are printed while the Liberty files are read
            if line and not LIBRARY_NOTE.match(line):
                raise ReportError(f"{path}:{number}: not understood: {line}")
            continue
        sections[current].append((number, line))
    return sections


def need(sections, path, name):
    if name not in sections:
        raise ReportError(f"{path}: section '{name}' is missing")
    return sections[name]


def read_cells(lines, path):
    cells = {}
    for number, line in lines:
        if not line:
            continue
        match = CELL_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line}")
        kind, name, count, area = match.groups()
        cells[name] = (kind, int(count), float(area))
    if not cells:
        raise ReportError(f"{path}: no cells")
    return cells


def read_group_slack(lines, path):
    worst = None
    for number, line in lines:
        if not line or line.startswith("Group") or set(line) == {"-"}:
            continue
        match = GROUP_SLACK.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line}")
        slack = float(match.group(2))
        worst = slack if worst is None else min(worst, slack)
    if worst is None:
        raise ReportError(f"{path}: a slack section has no timed group")
    return worst


def read_end_report(lines, path):
    ends = []
    for number, line in lines:
        stripped = line.strip()
        if (
            not stripped
            or stripped.startswith(("max_delay/setup group", "min_delay/hold group"))
            or stripped.startswith(("Required", "Endpoint"))
            or set(stripped) == {"-"}
        ):
            continue
        match = END_LINE.match(stripped)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line}")
        ends.append((match.group(1), float(match.group(5))))
    return ends


def read_full_paths(lines, path):
    """Start, end and slack of each path of a full report_checks."""
    paths = []
    start = end = None
    for number, line in lines:
        stripped = line.strip()
        if stripped.startswith("Startpoint:"):
            start = stripped.split(":", 1)[1].strip()
        elif stripped.startswith("Endpoint:"):
            end = stripped.split(":", 1)[1].strip()
        elif "slack (" in stripped:
            match = SLACK_LINE.match(line)
            if not match or start is None or end is None:
                raise ReportError(f"{path}:{number}: not understood: {line}")
            paths.append((start.split(" (")[0], end.split(" (")[0], float(match.group(1))))
            start = end = None
    return paths


def read_build(folder):
    path = folder / "sta.log"
    if not path.is_file():
        raise ReportError(f"{path} does not exist")
    sections = split_sections(path)
    for name in sections:
        known = name in ("cells", "unclocked and unconstrained", "internal paths slow", "end") or any(
            name == f"{kind} {corner}"
            for kind in ("setup slack", "hold slack", "setup paths", "hold endpoints")
            for corner in CORNERS
        )
        if not known:
            raise ReportError(f"{path}: unknown section '{name}'")
    need(sections, path, "end")

    unconstrained = [line for _, line in need(sections, path, "unclocked and unconstrained") if line]
    if unconstrained:
        raise ReportError(f"{path}: timing setup is incomplete:\n  " + "\n  ".join(unconstrained))

    build = {"cells": read_cells(need(sections, path, "cells"), path)}
    for corner in CORNERS:
        build[f"setup {corner}"] = read_group_slack(need(sections, path, f"setup slack {corner}"), path)
        build[f"hold {corner}"] = read_group_slack(need(sections, path, f"hold slack {corner}"), path)
        build[f"paths {corner}"] = read_full_paths(need(sections, path, f"setup paths {corner}"), path)
        build[f"hold ends {corner}"] = read_end_report(need(sections, path, f"hold endpoints {corner}"), path)
        if not build[f"paths {corner}"]:
            raise ReportError(f"{path}: no setup path at the {corner} corner")
    build["internal paths"] = read_full_paths(need(sections, path, "internal paths slow"), path)
    if not build["internal paths"]:
        raise ReportError(f"{path}: no register-to-register path")
    return build


def summary(name, build):
    cells = build["cells"]
    macros = {cell: value for cell, value in cells.items() if value[0] == "macro"}
    std_count = sum(count for kind, count, _ in cells.values() if kind == "cell")
    std_area = sum(area for kind, _, area in cells.values() if kind == "cell")
    macro_count = sum(count for _, count, _ in macros.values())
    macro_area = sum(area for _, _, area in macros.values())

    lines = [f"{name}"]
    lines.append(f"  standard cells     {std_count} ({std_area / 1e6:.3f} mm2)")
    lines.append(f"  macros             {macro_count} ({macro_area / 1e6:.3f} mm2)")
    for cell, (_, count, area) in sorted(macros.items()):
        lines.append(f"    {count:4d} x {cell}")
    lines.append(f"  cell area          {(std_area + macro_area) / 1e6:.3f} mm2")
    for corner in CORNERS:
        lines.append(
            f"  {corner:4s} corner        setup {build[f'setup {corner}']:+.3f} ns, "
            f"hold {build[f'hold {corner}']:+.3f} ns"
        )
    lines.append(f"  worst setup paths at the slow corner:")
    for start, end, slack in build["paths slow"][:WORST_PATHS]:
        lines.append(f"    {slack:+8.3f}  {start} -> {end}")
    lines.append(f"  worst paths from registers at the slow corner:")
    for start, end, slack in build["internal paths"][:WORST_PATHS]:
        lines.append(f"    {slack:+8.3f}  {start} -> {end}")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path)
    args = parser.parse_args()

    failed = False
    for folder in args.folders:
        try:
            build = read_build(folder)
        except ReportError as error:
            print(f"ERROR: {error}")
            failed = True
            continue
        print(summary(folder.name, build))
        # Hold before placement is only a guide, because the layout inserts the
        # hold buffers. Setup has to be met here already.
        for corner in CORNERS:
            if build[f"setup {corner}"] < 0:
                print(f"  FAIL: negative setup slack at the {corner} corner")
                failed = True
        hold_ends = build["hold ends fast"]
        if build["hold fast"] < 0 and hold_ends:
            print(f"  worst hold endpoint at the fast corner: {hold_ends[0][0]} ({hold_ends[0][1]:+.3f} ns)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
