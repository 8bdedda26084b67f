#!/usr/bin/env python3
"""Summarize the static timing logs of make synth, one folder per build, with tables by unit."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
WORST_PATHS = 10
LARGEST_UNITS = 5
REGISTER_GROUPS = 6

# Units by instance path, as runs of path components. The rule that starts
# nearest the top wins, and of two that start at the same level the first.
UNITS = (
    ("Cluster port", (r"gen_cluster\[\d+\]", "u_cluster_port")),
    ("IO port", (r"gen_io\[\d+\]", "u_io_port")),
    ("Tracker entry", ("u_tracker", r"gen_entry\[\d+\]", "u_entry")),
    ("Tracker, shared logic", ("u_tracker",)),
    ("Snoop filter", ("u_lookup", "gen_filter", "u_filter")),
    ("SLC tags", ("u_lookup", "u_slc_tags")),
    ("Lookup pipeline", ("u_lookup",)),
    ("SLC data and victim buffer", ("u_slc_data",)),
    ("Memory port", ("u_mem_port",)),
    ("Snoop engine", ("u_snoop",)),
    ("Maintenance engine", ("u_maint",)),
    ("Registers and monitors", ("u_regs",)),
    ("Region table", ("u_region",)),
    ("TDMA scheduler", ("u_tdma",)),
    ("Reset synchronizer", ("u_rst_sync",)),
)
TOP_UNIT = "Top and core levels"
PORTS_UNIT = "Ports"
WRAPPERS = ("u_core",)

SECTION = re.compile(r"^=== (.+) ===$")
CELL_LINE = re.compile(r"^(cell|macro) (\S+) (\d+) (\d+\.\d+)$")
GROUP_SLACK = re.compile(r"^(\S+)\s+(-?\d+\.\d+)$")
END_LINE = re.compile(r"^(\S+) \((\S+)\)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")
SLACK_LINE = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")
LIBRARY_NOTE = re.compile(r"^Warning: .*\.lib line \d+, ")
LEVEL_LINE = re.compile(r"^(\S+) (\d+) (\d+) (\d+) (\d+\.\d+)$")
GROUP_LINE = re.compile(r"^(\S+) (\S+) (\d+)$")
INDEX = re.compile(r"\[\d+\]")
SLEW_LIMIT = re.compile(r"^limit (\d+\.\d+)$")
SLEW_WORST = re.compile(r"^worst (\S+) (\d+\.\d+)$")
SLEW_OVER = re.compile(r"^over (\d+)$")
SLEW_PIN = re.compile(r"^pin (\S+) (\d+\.\d+)$")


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
        name = f":{match.group(1)}" if match.group(2) in ("output", "input") else match.group(1)
        ends.append((name, float(match.group(5))))
    return ends


def read_macro_slew(lines, path):
    """Limit, worst pin and slew, and the count of macro inputs over the limit."""
    found = {}
    pins = []
    for number, line in lines:
        if not line:
            continue
        match = SLEW_PIN.match(line)
        if match:
            pins.append((match.group(1), float(match.group(2))))
            continue
        for key, pattern in (("limit", SLEW_LIMIT), ("worst", SLEW_WORST), ("over", SLEW_OVER)):
            match = pattern.match(line)
            if match:
                found[key] = match.groups()
                break
        else:
            raise ReportError(f"{path}:{number}: not understood: {line}")
    if set(found) != {"limit", "worst", "over"}:
        raise ReportError(f"{path}: the macro input slew section is incomplete")
    if found["worst"][0] == "none":
        raise ReportError(f"{path}: no macro input pin was timed")
    if len(pins) != int(found["over"][0]):
        raise ReportError(f"{path}: the macro input slew section lists {len(pins)} pins of {found['over'][0]}")
    return {
        "limit": float(found["limit"][0]),
        "pin": found["worst"][0],
        "slew": float(found["worst"][1]),
        "over": len(pins),
        "pins": pins,
    }


def point_name(text):
    """Name of a start or end point, with ports marked by a leading colon."""
    name, _, kind = text.partition(" (")
    return f":{name}" if " port" in kind or kind.startswith("output") else name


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
            paths.append((point_name(start), point_name(end), float(match.group(1))))
            start = end = None
    return paths


def components(path):
    """Instance path as components; the hierarchy and generate scopes both separate."""
    return [part for part in re.split(r"[/.]", path) if part]


def unit_of(path):
    """(unit, instance) for a holding instance path, or None when no rule fits."""
    parts = components(path)
    if all(part in WRAPPERS for part in parts):
        return TOP_UNIT, "."
    for start in range(len(parts)):
        for unit, rule in UNITS:
            span = parts[start : start + len(rule)]
            if len(span) == len(rule) and all(re.fullmatch(pattern, part) for pattern, part in zip(rule, span)):
                return unit, "/".join(parts[: start + len(rule)])
    return None


def read_levels(lines, path):
    levels = {}
    for number, line in lines:
        if not line:
            continue
        match = LEVEL_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line}")
        level, cells, registers, macros, area = match.groups()
        levels[level] = (int(cells), int(registers), int(macros), float(area))
    if not levels:
        raise ReportError(f"{path}: no cells by instance")
    return levels


def read_register_groups(lines, path):
    groups = []
    for number, line in lines:
        if not line:
            continue
        match = GROUP_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line}")
        groups.append((match.group(1), match.group(2), int(match.group(3))))
    return groups


def units_of_build(build, path):
    """Registers, cells, macros and area of each unit, and its register groups."""
    units = {}
    for level, (cells, registers, macros, area) in build["levels"].items():
        found = unit_of(level)
        if found is None:
            raise ReportError(f"{path}: instance '{level}' belongs to no unit")
        unit, instance = found
        entry = units.setdefault(
            unit, {"instances": set(), "cells": 0, "registers": 0, "macros": 0, "area": 0.0, "groups": {}}
        )
        entry["instances"].add(instance)
        entry["cells"] += cells
        entry["registers"] += registers
        entry["macros"] += macros
        entry["area"] += area
    for level, signal, count in build["register groups"]:
        unit, instance = unit_of(level)
        inside = "/".join(components(level)[len(components(instance)) :] + [signal])
        inside = INDEX.sub("[*]", inside)
        groups = units[unit]["groups"]
        groups[inside] = groups.get(inside, 0) + count

    # Every cell and register of the design must land in exactly one unit
    total_cells = sum(count for kind, count, _ in build["unit cells"].values() if kind == "cell")
    total_macros = sum(count for kind, count, _ in build["unit cells"].values() if kind == "macro")
    total_area = sum(area for _, _, area in build["unit cells"].values())
    if sum(entry["cells"] for entry in units.values()) != total_cells:
        raise ReportError(f"{path}: the cells by instance do not add up to {total_cells}")
    if sum(entry["macros"] for entry in units.values()) != total_macros:
        raise ReportError(f"{path}: the macros by instance do not add up to {total_macros}")
    if abs(sum(entry["area"] for entry in units.values()) - total_area) > 1e-3 * total_area:
        raise ReportError(f"{path}: the area by instance does not add up to {total_area:.0f}")
    for entry in units.values():
        if sum(entry["groups"].values()) != entry["registers"]:
            raise ReportError(f"{path}: the register groups do not add up to the registers of a unit")
    return units


def point_unit(name):
    """Unit of a register, macro pin or port named in a timing report."""
    if name.startswith(":"):
        return PORTS_UNIT
    cell = name.rsplit("/", 1)[0] if "/" in name else name
    found = unit_of(cell)
    if found is not None:
        return found[0]
    # A flat netlist names a register of the top or the core by its full path
    if all(part in WRAPPERS for part in components(cell)[:-1]):
        return TOP_UNIT
    raise ReportError(f"'{name}' belongs to no unit")


def worst_by_unit(ends):
    worst = {}
    for endpoint, slack in ends:
        unit = point_unit(endpoint)
        worst[unit] = min(worst.get(unit, slack), slack)
    return worst


def read_sections(path, known):
    if not path.is_file():
        raise ReportError(f"{path} does not exist")
    sections = split_sections(path)
    for name in sections:
        if name not in known:
            raise ReportError(f"{path}: unknown section '{name}'")
    need(sections, path, "end")
    return sections


def read_build(folder):
    """Timing and totals of the flat netlist, and sizes by unit of the one with levels."""
    path = folder / "sta.log"
    known = {"cells", "unclocked and unconstrained", "internal paths slow", "macro input slew", "end"} | {
        f"{kind} {corner}"
        for kind in ("setup slack", "hold slack", "setup paths", "hold endpoints", "setup ends", "hold ends")
        for corner in CORNERS
    }
    sections = read_sections(path, known)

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
        for check in ("setup", "hold"):
            ends = read_end_report(need(sections, path, f"{check} ends {corner}"), path)
            if not ends:
                raise ReportError(f"{path}: no {check} endpoint at the {corner} corner")
            build[f"{check} ends by unit {corner}"] = ends
    build["macro slew"] = read_macro_slew(need(sections, path, "macro input slew"), path)
    build["internal paths"] = read_full_paths(need(sections, path, "internal paths slow"), path)
    if not build["internal paths"]:
        raise ReportError(f"{path}: no register-to-register path")

    path = folder / "units" / "units.log"
    sections = read_sections(path, {"cells", "levels", "register groups", "end"})
    build["unit cells"] = read_cells(need(sections, path, "cells"), path)
    build["levels"] = read_levels(need(sections, path, "levels"), path)
    build["register groups"] = read_register_groups(need(sections, path, "register groups"), path)
    build["units"] = units_of_build(build, path)
    return build


def unit_rows(build):
    """Units by area, largest first, as table rows."""
    units = build["units"]
    total = sum(entry["area"] for entry in units.values())
    rows = []
    for unit, entry in sorted(units.items(), key=lambda item: -item[1]["area"]):
        rows.append(
            [
                unit,
                f"{len(entry['instances'])}",
                f"{entry['registers']:,}",
                f"{entry['cells']:,}",
                f"{entry['macros']}",
                f"{entry['area'] / 1e6:.3f}",
                f"{100 * entry['area'] / total:.1f}",
            ]
        )
    rows.append(
        [
            "Total",
            "",
            f"{sum(entry['registers'] for entry in units.values()):,}",
            f"{sum(entry['cells'] for entry in units.values()):,}",
            f"{sum(entry['macros'] for entry in units.values())}",
            f"{total / 1e6:.3f}",
            "100.0",
        ]
    )
    return rows


def timing_rows(build):
    """Worst setup and hold slack of each unit's endpoints at both corners."""
    columns = [(check, corner) for corner in CORNERS for check in ("setup", "hold")]
    worst = {column: worst_by_unit(build[f"{column[0]} ends by unit {column[1]}"]) for column in columns}
    # A unit missing from a list has all its endpoints above the last one listed
    floor = {column: max(slack for _, slack in build[f"{column[0]} ends by unit {column[1]}"]) for column in columns}
    units = list(build["units"]) + [PORTS_UNIT]
    rows = []
    for unit in sorted(units, key=lambda name: worst[("setup", "slow")].get(name, float("inf"))):
        row = [unit]
        entry = build["units"].get(unit)
        for column in columns:
            if entry is not None and entry["registers"] == 0 and entry["macros"] == 0:
                row.append("no endpoint")
            elif unit in worst[column]:
                row.append(f"{worst[column][unit]:+.3f}")
            else:
                row.append(f"> {floor[column]:+.3f}")
        rows.append(row)
    return rows


UNIT_HEADER = ["Unit", "Instances", "Registers", "Cells", "Macros", "Area (mm²)", "Share (%)"]
TIMING_HEADER = ["Unit", "Setup, slow (ns)", "Hold, slow (ns)", "Setup, fast (ns)", "Hold, fast (ns)"]


def rst_table(header, rows):
    widths = [max(len(row[index]) for row in [header] + rows) for index in range(len(header))]
    rule = " ".join("=" * width for width in widths)
    lines = [rule, " ".join(cell.ljust(width) for cell, width in zip(header, widths)).rstrip(), rule]
    for row in rows:
        lines.append(" ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return lines


def markdown_table(header, rows):
    lines = ["| " + " | ".join(header) + " |", "|" + "|".join("---" for _ in header) + "|"]
    for row in rows:
        lines.append("| " + " | ".join(row) + " |")
    return lines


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
    slew = build["macro slew"]
    lines.append(
        f"  macro inputs       worst transition {slew['slew']:.3f} ns of {slew['limit']:.3f} ns "
        f"({slew['pin']}), {slew['over']} over the limit"
    )
    level_cells = build["unit cells"]
    lines.append(
        "  netlist with module levels: "
        f"{sum(count for kind, count, _ in level_cells.values() if kind == 'cell')} standard cells, "
        f"{sum(area for _, _, area in level_cells.values()) / 1e6:.3f} mm2 with the macros"
    )
    lines.append("  units by area, in the netlist with module levels:")
    lines.extend("    " + line for line in rst_table(UNIT_HEADER, unit_rows(build)))
    lines.append(f"  largest register groups of the {LARGEST_UNITS} largest units:")
    largest = sorted(build["units"].items(), key=lambda item: -item[1]["area"])[:LARGEST_UNITS]
    for unit, entry in largest:
        lines.append(f"    {unit} (x{len(entry['instances'])}), {entry['registers']} registers:")
        for group, count in sorted(entry["groups"].items(), key=lambda item: -item[1])[:REGISTER_GROUPS]:
            lines.append(f"      {count:8d}  {group}")
    lines.append("  worst slack by unit, over the endpoints listed:")
    lines.extend("    " + line for line in rst_table(TIMING_HEADER, timing_rows(build)))
    lines.append(f"  worst setup paths at the slow corner:")
    for start, end, slack in build["paths slow"][:WORST_PATHS]:
        lines.append(f"    {slack:+8.3f}  {point_unit(start)} -> {point_unit(end)}: {start.lstrip(':')} -> {end.lstrip(':')}")
    lines.append(f"  worst paths from registers at the slow corner:")
    for start, end, slack in build["internal paths"][:WORST_PATHS]:
        lines.append(f"    {slack:+8.3f}  {point_unit(start)} -> {point_unit(end)}: {start.lstrip(':')} -> {end.lstrip(':')}")
    return "\n".join(lines)


def write_tables(folder, builds):
    """Unit tables of every build, in reStructuredText and Markdown."""
    rst = []
    markdown = []
    for name, build in builds.items():
        for title, header, rows in (
            (f"{name}: units by area", UNIT_HEADER, unit_rows(build)),
            (f"{name}: worst slack by unit", TIMING_HEADER, timing_rows(build)),
        ):
            rst += [title, "", *rst_table(header, rows), ""]
            markdown += [f"**{title}**", "", *markdown_table(header, rows), ""]
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "units.rst").write_text("\n".join(rst))
    (folder / "units.md").write_text("\n".join(markdown))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path)
    parser.add_argument("--tables", type=Path, help="folder for units.rst and units.md")
    args = parser.parse_args()

    failed = False
    unread = False
    builds = {}
    for folder in args.folders:
        try:
            build = read_build(folder)
        except ReportError as error:
            print(f"ERROR: {error}")
            failed = unread = True
            continue
        builds[folder.name] = build
        print(summary(folder.name, build))
        # Hold before placement is only a guide, because the layout inserts the
        # hold buffers. Setup and the macros' input transition have to be met
        # here already.
        for corner in CORNERS:
            if build[f"setup {corner}"] < 0:
                print(f"  FAIL: negative setup slack at the {corner} corner")
                failed = True
        if build["macro slew"]["over"]:
            print(f"  FAIL: {build['macro slew']['over']} macro input pins over their transition limit:")
            for pin, slew in build["macro slew"]["pins"][:WORST_PATHS]:
                print(f"    {slew:.3f} ns  {pin}")
            failed = True
        hold_ends = build["hold ends fast"]
        if build["hold fast"] < 0 and hold_ends:
            print(f"  worst hold endpoint at the fast corner: {hold_ends[0][0].lstrip(':')} ({hold_ends[0][1]:+.3f} ns)")
    # The tables are written whenever every log was read, also when a check
    # fails, so that a failing run can still be compared by unit
    if args.tables and not unread:
        write_tables(args.tables, builds)
        print(f"unit tables in {args.tables / 'units.rst'} and {args.tables / 'units.md'}")
    if failed:
        print("FAIL: see the lines above")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
