#!/usr/bin/env python3
"""Summarize the unit layouts of make pnr and fail unless every unit signs off."""

import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "syn"))
from read_reports import CORNERS, ReportError, need, read_group_slack, split_sections  # noqa: E402

PLATFORM = "ihp-sg13g2"

STEP_LOG = re.compile(r"^(\d)_(\d+_)?\w+\.log$")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB")
DESIGN_LINE = re.compile(r"^(\w+) (\d+(?:\.\d+)?)$")
DESIGN_KEYS = ("cells", "cell_area", "macros", "macro_area", "core_area")
WIRING_KEYS = ("unrouted", "antenna_nets")


def read_steps(log_dir):
    """Elapsed seconds and peak memory in MB of every finished step, in order."""
    steps = []
    for path in sorted(log_dir.glob("*.log")):
        if not STEP_LOG.match(path.name):
            continue
        match = None
        for line in path.read_text(errors="replace").splitlines():
            match = ELAPSED.search(line) or match
        if match:
            hours, minutes, seconds, peak = match.groups()
            elapsed = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
            steps.append((path.stem, elapsed, int(peak) / 1024))
        else:
            steps.append((path.stem, None, None))
    return steps


def read_values(lines, path, keys):
    values = {}
    for number, line in lines:
        if not line:
            continue
        match = DESIGN_LINE.match(line)
        if not match or match.group(1) not in keys:
            raise ReportError(f"{path}:{number}: not understood: {line}")
        values[match.group(1)] = float(match.group(2))
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path} does not exist")
    sections = split_sections(path)
    need(sections, path, "end")
    figures = read_values(need(sections, path, "design"), path, DESIGN_KEYS)
    figures.update(read_values(need(sections, path, "wiring"), path, WIRING_KEYS))
    unconstrained = [line for _, line in need(sections, path, "unclocked and unconstrained") if line]
    if unconstrained:
        raise ReportError(f"{path}: timing setup is incomplete:\n  " + "\n  ".join(unconstrained))
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            figures[f"{kind} {corner}"] = read_group_slack(need(sections, path, f"{kind} slack {corner}"), path)
    return figures


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"{path} does not exist")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type:"))


def check_unit(work, unit):
    """Print one unit's steps and figures, and return its failures."""
    log_dir = work / unit / "logs" / PLATFORM / unit / "base"
    reports = work / unit / "reports" / PLATFORM / unit / "base"
    results = work / unit / "results" / PLATFORM / unit / "base"

    print(f"== {unit}")
    print("step                          time (s)   peak memory (MB)")
    for name, elapsed, peak in read_steps(log_dir):
        if elapsed is None:
            print(f"{name:28s}  did not finish")
        else:
            print(f"{name:28s}  {elapsed:8.0f}   {peak:8.0f}")

    try:
        figures = read_signoff(reports / "6_signoff.rpt")
        figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    except ReportError as error:
        return [str(error)]

    failures = []
    gds = results / "6_final.gds"
    if not gds.is_file() or gds.stat().st_size == 0:
        failures.append(f"no merged GDS at {gds}")

    used = figures["cell_area"] + figures["macro_area"]
    print(f"standard cells      {figures['cells']:.0f} ({figures['cell_area'] / 1e6:.3f} mm2)")
    print(f"macros              {figures['macros']:.0f} ({figures['macro_area'] / 1e6:.3f} mm2)")
    print(f"core                {figures['core_area'] / 1e6:.3f} mm2, {100 * used / figures['core_area']:.1f}% used")
    print(f"unrouted nets       {figures['unrouted']:.0f}")
    print(f"router DRC          {figures['drc']}")
    print(f"antenna nets        {figures['antenna_nets']:.0f}")
    for corner in CORNERS:
        print(f"{corner:4s} corner         setup {figures[f'setup {corner}']:+.3f} ns, hold {figures[f'hold {corner}']:+.3f} ns")

    for key, label in (("unrouted", "unrouted nets"), ("drc", "router DRC violations"), ("antenna_nets", "antenna violations")):
        if figures[key]:
            failures.append(f"{figures[key]:.0f} {label}")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if figures[f"{kind} {corner}"] < 0:
                failures.append(f"negative {kind} slack at the {corner} corner")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="the run folder (PNR_DIR)")
    parser.add_argument("units", nargs="+", help="the units to check")
    args = parser.parse_args()

    failed = []
    for unit in args.units:
        failures = check_unit(args.work, unit)
        for failure in failures:
            print(f"FAIL: {unit}: {failure}")
        if failures:
            failed.append(unit)
        print()
    print(f"{len(args.units) - len(failed)} of {len(args.units)} units sign off")
    if failed:
        print("failed: " + " ".join(failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
