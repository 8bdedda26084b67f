#!/usr/bin/env python3
"""Run the top-level tests of the hn build and the memory unit tests under Verilator and report
line and branch coverage."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
sys.path.insert(0, str(REPO / "dv"))
import run_test  # noqa: E402

ACCESS_CONFIG = HERE / "tb_access.vlt"


@dataclass
class Bench:
    """A testbench top that coverage runs, with the file list its tests name."""
    top: str
    file_list: str
    sources: list


# The memory port's rarer paths (reads waiting for a victim or for the return
# path) need more victims at once than admission lets top-level traffic make,
# so its own bench counts too
BENCHES = [
    Bench("tb_hn", "rtl/hn.f", ["-f", "rtl/hn.f", "dv/tb/tb_hn.sv"]),
    Bench("tb_memory", "dv/units/memory/memory.f", ["-f", "dv/units/memory/memory.f"]),
]
EXCLUSIONS = HERE / "exclusions"
RTL_PREFIX = "rtl/"
TARGET = 90.0
# Cover points that no test reaches yet, each with its reason. Any other
# cover point that is not hit fails the run.
UNHIT_COVERS = {
    "ReturnsOfBothClassesWait": "no test has a time-critical and a best-effort read waiting for the write "
                                "queue's return path at once",
    "LogBeforeReuse": "no test opens a snoop round on an identifier whose timeout still waits for the log",
}
AREAS = 20

VERILATOR_FLAGS = [
    "--cc", "--exe", "--vpi", "--prefix", "Vtop", "-o", "Vtop",
    "--timescale", "1ns/1ps",
    "--timing", "--assert", "--coverage-line", "--coverage-user",
    # GCC spent over 20 minutes on the unsplit functions of the model
    "--output-split-cfuncs", "1000",
    "-Wno-fatal",
]
# The cold code only registers the coverage points and runs once
MAKE_FLAGS = ["OPT_FAST=-O2", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# Every run starts from zero, also where the list asks for a random start.
# Verilator is two-state and sees no falling edge of rst_ni at time zero when
# the reset starts low, so random values would stay in the flops until the
# first clock and trip reset_quiet. The random starts are run by make test.
RUN_FLAGS = ["+verilator+rand+reset+0"]

POINT = re.compile(r"C '(.*)' (\d+)$")
BRANCH_KINDS = ("if", "else", "cond_then", "cond_else")
EXCLUSION_KINDS = ("ifdef", "any", "line", "branch", "block", "case", "elsif", *BRANCH_KINDS)


class ReportError(Exception):
    pass


# Builds and test runs

@dataclass
class Build:
    name: str
    bench: Bench
    parameters: list
    directory: Path = None
    error: str = ""

    @property
    def binary(self):
        return self.directory / "obj" / "Vtop"


@dataclass
class Job:
    test: run_test.Test
    build: Build = None
    plusargs: list = field(default_factory=list)
    error: str = ""


def split_args(words):
    """Parameters for the build and plusargs for the run, from a test's args."""
    parameters, plusargs = [], []
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-G" and index + 1 < len(words):
            parameters.append(words[index + 1])
            index += 2
            continue
        if word.startswith("-G") and "=" in word:
            parameters.append(word[2:])
        elif word.startswith("+"):
            plusargs.append(word)
        else:
            raise ValueError(f"simulator option '{word}' has no Verilator counterpart")
        index += 1
    for parameter in parameters:
        if not re.match(r"[A-Za-z_][A-Za-z0-9_]*=\S+$", parameter):
            raise ValueError(f"bad parameter '{parameter}'")
    return sorted(parameters), plusargs


def select_jobs(tests):
    jobs, builds = [], {}
    for test in tests:
        bench = next((b for b in BENCHES if test.top == b.top and test.files == [b.file_list]),
                     None)
        if bench is None or not test.cocotb:
            continue
        job = Job(test)
        try:
            parameters, job.plusargs = split_args(test.args)
        except ValueError as error:
            job.error = str(error)
            jobs.append(job)
            continue
        name = "_".join([bench.top] + [p.replace("=", "") for p in parameters])
        job.build = builds.setdefault(name, Build(name, bench, parameters))
        jobs.append(job)
    return jobs, list(builds.values())


def cocotb_paths(python):
    def config(*words):
        result = subprocess.run([python, "-m", "cocotb_tools.config", *words],
                                capture_output=True, text=True, check=False)
        if result.returncode != 0 or not result.stdout.strip():
            raise RuntimeError(f"cocotb is not usable from {python}: {result.stderr.strip()}")
        return result.stdout.strip()

    return config("--lib-dir"), Path(config("--share")) / "lib" / "verilator" / "verilator.cpp"


def build_model(build, root, jobs, library, harness):
    build.directory = root / "model" / build.name
    shutil.rmtree(build.directory, ignore_errors=True)
    build.directory.mkdir(parents=True)
    verilate = ["verilator", *VERILATOR_FLAGS,
                "-Mdir", str(build.directory / "obj"),
                "-LDFLAGS", f"-Wl,-rpath,{library} -L{library} -lcocotbvpi_verilator",
                "--top-module", build.bench.top,
                *[f"-G{parameter}" for parameter in build.parameters],
                str(ACCESS_CONFIG), *build.bench.sources, str(harness)]
    compile_model = ["make", "-C", str(build.directory / "obj"), "-j", str(jobs),
                     "-f", "Vtop.mk", *MAKE_FLAGS]
    log_path = build.directory / "build.log"
    start = time.monotonic()
    with log_path.open("w") as log:
        for argv in (verilate, compile_model):
            log.write(shlex.join(argv) + "\n")
            log.flush()
            code = subprocess.run(argv, cwd=REPO, stdout=log, stderr=subprocess.STDOUT).returncode
            if code != 0:
                build.error = f"{argv[0]} exit {code}, log: {log_path}"
                break
    if not build.error and not build.binary.is_file():
        build.error = f"no model after the build, log: {log_path}"
    word = "FAIL" if build.error else "built"
    print(f"{word:5} model {build.name:26} {time.monotonic() - start:7.1f} s  {build.error}",
          flush=True)


def run_job(job, root, gpi_environment):
    test = job.test
    start = time.monotonic()
    if job.error:
        return run_test.Outcome(test, False, job.error, 0.0), None
    if job.build.error:
        return run_test.Outcome(test, False, f"model {job.build.name} did not build", 0.0), None

    out = root / "tests" / test.name
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    results = out / "results.xml"
    data = out / "coverage.dat"
    argv = [str(job.build.binary), f"+verilator+seed+{test.seed}", *RUN_FLAGS,
            f"+verilator+coverage+file+{data}", *job.plusargs]

    environment = dict(os.environ)
    paths = [str(REPO / "dv" / "tests"), str(REPO / "dv")]
    if environment.get("PYTHONPATH"):
        paths.append(environment["PYTHONPATH"])
    environment.update(gpi_environment)
    environment.update({
        "COCOTB_TEST_MODULES": test.module,
        "COCOTB_TOPLEVEL": test.top,
        "COCOTB_RANDOM_SEED": str(test.seed),
        "COCOTB_RESULTS_FILE": str(results),
        "COCOTB_ANSI_OUTPUT": "0",
        "COCOTB_TRUST_INERTIAL_WRITES": "1",
        "TOPLEVEL_LANG": "verilog",
        "PYTHONPATH": os.pathsep.join(paths),
    })

    with (out / "sim.log").open("w") as log:
        log.write(shlex.join(argv) + "\n")
        log.flush()
        process = subprocess.Popen(argv, cwd=REPO, env=environment, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=test.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - start

    if code is None:
        return run_test.Outcome(test, False, f"timed out after {test.timeout} s", seconds), None
    passed, detail = run_test.judge_results(results)
    if code != 0:
        return run_test.Outcome(test, False, f"simulator exit {code} (assertion or error), {detail}",
                                seconds), None
    if not data.is_file():
        return run_test.Outcome(test, False, f"{detail}, but no coverage data", seconds), None
    return run_test.Outcome(test, passed, detail, seconds), data


# Coverage data

@dataclass
class Point:
    file: str
    line: int
    kind: str
    comment: str
    spans: list
    count: int


def parse_spans(text, line):
    if not text:
        return []
    spans = []
    for item in text.split(","):
        first, _, last = item.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ReportError(f"bad line list '{text}' at line {line}")
        spans.extend(range(int(first), int(last or first) + 1))
    return spans


def read_points(path):
    """Points of a merged data file, summed over instances and parameter sets."""
    points = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        match = POINT.match(text)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{text[:80]}'")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise ReportError(f"{path}:{number}: cannot parse field '{item}'")
                fields[key] = value
        missing = [key for key in ("f", "l", "t", "o") if key not in fields]
        if missing or not fields["l"].isdigit():
            raise ReportError(f"{path}:{number}: point without {', '.join(missing) or 'line'}")
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
        spans = parse_spans(fields.get("S", ""), number)
        point = points.get(key)
        if point is None:
            points[key] = Point(fields["f"], int(fields["l"]), fields["t"], fields["o"], spans,
                                int(match.group(2)))
        else:
            point.count += int(match.group(2))
            point.spans = sorted(set(point.spans) | set(spans))
    return list(points.values())


@dataclass
class Exclusion:
    files: str
    kind: str
    pattern: re.Pattern
    reason: str
    where: str
    used: int = 0

    def matches(self, point, sources):
        if not fnmatch.fnmatchcase(point.file, self.files):
            return False
        lines = sources(point.file)
        if self.kind == "ifdef":
            return point.line in sources.guarded(point.file, self.pattern)
        if self.kind not in ("any", point.kind, point.comment):
            return False
        return 0 < point.line <= len(lines) and bool(self.pattern.search(lines[point.line - 1]))


def read_exclusions(path):
    exclusions = []
    if not path.is_file():
        return exclusions
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        where = f"{path.relative_to(REPO)}:{number}"
        fields = [item.strip() for item in text.split("|", 3)]
        if len(fields) != 4 or not all(fields):
            raise ReportError(f"{where}: expected files | kind | pattern | reason")
        files, kind, pattern, reason = fields
        if not any(fnmatch.fnmatchcase(str(f.relative_to(REPO)), files) for f in REPO.glob("rtl/**/*")):
            raise ReportError(f"{where}: no file of rtl/ matches {files}")
        if kind not in EXCLUSION_KINDS:
            raise ReportError(f"{where}: kind '{kind}' is none of {', '.join(EXCLUSION_KINDS)}")
        try:
            compiled = re.compile(pattern)
        except re.error as error:
            raise ReportError(f"{where}: bad pattern: {error}") from None
        exclusions.append(Exclusion(files, kind, compiled, reason, where))
    return exclusions


class Sources:
    def __init__(self):
        self.cache = {}
        self.regions = {}

    def __call__(self, name):
        if name not in self.cache:
            path = REPO / name
            self.cache[name] = path.read_text().splitlines() if path.is_file() else []
        return self.cache[name]

    def guarded(self, name, macro):
        """Lines between `ifdef MACRO and its `else or `endif."""
        key = (name, macro.pattern)
        if key not in self.regions:
            lines, depth, inside = set(), 0, False
            for number, text in enumerate(self(name), 1):
                directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
                word = directive.group(1) if directive else ""
                if inside:
                    if word in ("ifdef", "ifndef"):
                        depth += 1
                    elif word == "endif" and depth:
                        depth -= 1
                    elif word in ("elsif", "else", "endif") and not depth:
                        inside = False
                        continue
                    lines.add(number)
                elif word == "ifdef" and macro.fullmatch(directive.group(2)):
                    inside, depth = True, 0
            self.regions[key] = lines
        return self.regions[key]


def write_points(path, points):
    """Write points in Verilator's format so that its own tools read them."""
    with path.open("w") as out:
        out.write("# SystemC::Coverage-3\n")
        for index, point in enumerate(points):
            fields = [("f", point.file), ("l", str(point.line)), ("n", str(index)),
                      ("t", point.kind), ("page", f"v_{point.kind}/{Path(point.file).stem}"),
                      ("o", point.comment)]
            if point.spans:
                fields.append(("S", spans_text(point.spans)))
            fields.append(("h", Path(point.file).stem))
            body = "".join(f"\x01{key}\x02{value}" for key, value in fields)
            out.write(f"C '{body}' {point.count}\n")


def spans_text(lines):
    runs = []
    for line in lines:
        if runs and line == runs[-1][1] + 1:
            runs[-1][1] = line
        else:
            runs.append([line, line])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in runs)


# Summary

@dataclass
class Unit:
    name: str
    lines: dict = field(default_factory=dict)
    branches_total: int = 0
    branches_hit: int = 0
    missed_branches: list = field(default_factory=list)

    @property
    def line_percent(self):
        return percent(sum(self.lines.values()), len(self.lines))

    @property
    def branch_percent(self):
        return percent(self.branches_hit, self.branches_total)

    def under_target(self):
        return self.line_percent < TARGET or self.branch_percent < TARGET


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(points):
    units = {}
    covers = []
    for point in points:
        unit = units.setdefault(point.file, Unit(point.file))
        if point.kind == "user":
            covers.append(point)
            continue
        if point.kind == "branch":
            if point.comment not in BRANCH_KINDS:
                raise ReportError(f"{point.file}:{point.line}: unknown branch '{point.comment}'")
            unit.branches_total += 1
            if point.count:
                unit.branches_hit += 1
            else:
                unit.missed_branches.append((point.line, point.comment))
        elif point.kind != "line":
            raise ReportError(f"{point.file}:{point.line}: unexpected point type '{point.kind}'")
        for line in point.spans or ([point.line] if point.kind == "line" else []):
            unit.lines[line] = unit.lines.get(line, False) or point.count > 0
    return [u for u in sorted(units.values(), key=lambda u: u.name) if u.lines or u.branches_total], covers


def uncovered_areas(units, sources):
    """Runs of missed lines with no hit line between them, and missed branches
    on hit lines, with the most missed lines and branches first."""
    areas = []
    for unit in units:
        placed = set()
        run = []
        for line in sorted(unit.lines) + [None]:
            if line is not None and not unit.lines[line]:
                run.append(line)
                continue
            if run:
                inside = [b for b in unit.missed_branches if run[0] <= b[0] <= run[-1]]
                placed.update(inside)
                areas.append((len(run), len(inside), unit.name, run[0], run[-1], ""))
            run = []
        for line, arm in sorted(set(unit.missed_branches) - placed):
            areas.append((0, 1, unit.name, line, line, f"{arm} arm of "))
    areas.sort(key=lambda area: (-(area[0] + area[1]), -area[0], area[2], area[3]))
    described = []
    for size, branches, name, first, last, prefix in areas[:AREAS]:
        text = sources(name)[first - 1].strip() if first <= len(sources(name)) else ""
        described.append((size, branches, name, first, last, prefix + text))
    return described


def write_summary(path, units, covers, outcomes, exclusions, excluded, timing):
    lines = []
    add = lines.append
    passed = sum(1 for o in outcomes if o.passed)
    failed = sum(1 for o in outcomes if not o.passed and not o.test.known)
    known = sum(1 for o in outcomes if not o.passed and o.test.known)
    add("Line and branch coverage of the hn build and the memory unit bench under Verilator "
        "(make coverage)")
    add("")
    add(f"Tests: {len(outcomes)} run, {passed} passed, {failed} failed, {known} known issues")
    add(f"Time: {timing}")
    add(f"Exclusions: {len(exclusions)} entries, {excluded} points")
    add(f"Target: {TARGET:.0f}% of lines and of branches in every unit")
    add("")

    header = f"{'unit':40} {'lines':>6} {'hit':>6} {'line %':>7} {'branches':>9} {'hit':>6} {'branch %':>9}"
    add(header)
    add("-" * len(header))
    total_lines = total_hit = total_branches = total_branch_hit = 0
    for unit in units:
        hit = sum(unit.lines.values())
        mark = "  under target" if unit.under_target() else ""
        add(f"{unit.name:40} {len(unit.lines):6} {hit:6} {unit.line_percent:7.1f} "
            f"{unit.branches_total:9} {unit.branches_hit:6} {unit.branch_percent:9.1f}{mark}")
        total_lines += len(unit.lines)
        total_hit += hit
        total_branches += unit.branches_total
        total_branch_hit += unit.branches_hit
    add("-" * len(header))
    add(f"{'total':40} {total_lines:6} {total_hit:6} {percent(total_hit, total_lines):7.1f} "
        f"{total_branches:9} {total_branch_hit:6} {percent(total_branch_hit, total_branches):9.1f}")
    add("")

    under = [unit.name for unit in units if unit.under_target()]
    if under:
        add(f"Under {TARGET:.0f}% of lines or branches ({len(under)} of {len(units)} units):")
        lines.extend(f"  {name}" for name in under)
    else:
        add(f"Every unit reaches {TARGET:.0f}% of lines and branches.")
    add("")

    add("Largest uncovered areas (missed lines, missed branches, place, first line):")
    for size, branches, name, first, last, text in uncovered_areas(units, Sources()):
        place = f"{name}:{first}" if first == last else f"{name}:{first}-{last}"
        add(f"  {size:4} {branches:4}  {place:44} {text[:70]}")
    add("")

    hit_covers = sorted({(p.file, p.line, p.comment) for p in covers if p.count})
    all_covers = sorted({(p.file, p.line, p.comment) for p in covers})
    add(f"Cover points: {len(hit_covers)} of {len(all_covers)} hit")
    missed = []
    for cover in all_covers:
        if cover in hit_covers:
            if cover[2] in UNHIT_COVERS:
                add(f"  listed as not hit but hit now, take it off the list: {cover[2]}")
        elif cover[2] in UNHIT_COVERS:
            add(f"  not hit, listed: {cover[2]} ({cover[0]}:{cover[1]}): {UNHIT_COVERS[cover[2]]}")
        else:
            add(f"  not hit: {cover[2]} ({cover[0]}:{cover[1]})")
            missed.append(cover[2])
    path.write_text("\n".join(lines) + "\n")
    return under + missed


def shown(path):
    return path.relative_to(REPO) if path.is_relative_to(REPO) else path


def report(root, data_files, outcomes, timing):
    for data in data_files:
        read_points(data)
    merged = root / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)],
                   cwd=REPO, check=True)
    if not merged.is_file():
        raise ReportError("verilator_coverage wrote no merged data")

    sources = Sources()
    exclusions = read_exclusions(EXCLUSIONS)
    kept, excluded = [], 0
    for point in read_points(merged):
        if not point.file.startswith(RTL_PREFIX):
            continue
        exclusion = next((e for e in exclusions if e.matches(point, sources)), None)
        if exclusion:
            exclusion.used += 1
            excluded += 1
        else:
            kept.append(point)
    stale = [e.where for e in exclusions if not e.used]
    if stale:
        raise ReportError(f"exclusions that match no point: {', '.join(stale)}")
    if not kept:
        raise ReportError("no coverage point of the RTL in the data")

    rtl = root / "rtl.dat"
    write_points(rtl, kept)
    annotated = root / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-all",
                    "--annotate-min", "1", str(rtl)], cwd=REPO, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(root / "rtl.info"), str(rtl)],
                   cwd=REPO, check=True)

    units, covers = summarize(kept)
    summary = root / "summary.txt"
    under = write_summary(summary, units, covers, outcomes, exclusions, excluded, timing)
    print(summary.read_text(), end="")
    print(f"coverage: summary in {shown(summary)}, annotated sources in {shown(annotated)}")
    if under:
        print(f"coverage: {len(under)} units under {TARGET:.0f}% of lines or branches or unlisted cover "
              f"points not hit: {', '.join(under)}")
    return under


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", type=Path, default=REPO / "dv" / "tests" / "list.txt")
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "coverage")
    parser.add_argument("--tests", default="", help="comma-separated names to run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--report-only", action="store_true",
                        help="summarize the data of the last run again")
    options = parser.parse_args()
    root = options.build_dir.resolve()
    start = time.monotonic()

    try:
        jobs, builds = select_jobs(run_test.parse_list(options.list))
    except (OSError, run_test.ListError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 2
    if options.tests:
        wanted = [name for name in options.tests.split(",") if name]
        unknown = [name for name in wanted if name not in {j.test.name for j in jobs}]
        if unknown:
            print(f"coverage: no covered test named {', '.join(unknown)}", file=sys.stderr)
            return 2
        jobs = [job for job in jobs if job.test.name in wanted]
        builds = [b for b in builds if any(job.build is b for job in jobs)]
    if not jobs:
        print(f"coverage: {options.list} lists no cocotb test of a covered bench", file=sys.stderr)
        return 2

    if options.report_only:
        data_files = sorted((root / "tests").glob("*/coverage.dat"))
        if not data_files:
            print("coverage: no data of an earlier run", file=sys.stderr)
            return 1
        try:
            failed = report(root, data_files, [], "not measured (report only)")
        except (ReportError, subprocess.CalledProcessError) as error:
            print(f"coverage: {error}", file=sys.stderr)
            return 1
        return 1 if failed else 0

    try:
        gpi_environment = run_test.cocotb_environment()
        library, harness = cocotb_paths(sys.executable)
    except RuntimeError as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 2

    root.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(len(builds)) as pool:
        list(pool.map(lambda build: build_model(build, root, options.jobs, library, harness),
                      builds))
    built = time.monotonic()

    shutil.rmtree(root / "tests", ignore_errors=True)
    outcomes, data_files = [], []
    with concurrent.futures.ThreadPoolExecutor(max(1, options.jobs)) as pool:
        futures = [pool.submit(run_job, job, root, gpi_environment) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            outcome, data = future.result()
            outcomes.append(outcome)
            if data:
                data_files.append(data)
            test = outcome.test
            word = "PASS" if outcome.passed else ("KNOWN" if test.known else "FAIL")
            print(f"{word:5} {test.name:32} {outcome.seconds:7.1f} s  {outcome.detail}", flush=True)
            if not outcome.passed:
                print(f"      log: {root / 'tests' / test.name / 'sim.log'}", flush=True)
    finished = time.monotonic()

    failed = [o for o in outcomes if not o.passed and not o.test.known]
    for outcome in outcomes:
        if not outcome.passed and outcome.test.known:
            print(f"known issue {outcome.test.name}: {outcome.test.known}")
    timing = (f"{finished - start:.0f} s ({built - start:.0f} s to build "
              f"{len(builds)} models, {finished - built:.0f} s of tests on {options.jobs} jobs)")

    status = 1 if failed else 0
    if not data_files:
        print("coverage: no test left coverage data", file=sys.stderr)
        return 1
    try:
        if report(root, sorted(data_files), sorted(outcomes, key=lambda o: o.test.name), timing):
            status = 1
    except (ReportError, subprocess.CalledProcessError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        status = 1
    print(f"coverage: {len(outcomes) - len(failed)} passed, {len(failed)} failed")
    return status


if __name__ == "__main__":
    sys.exit(main())
