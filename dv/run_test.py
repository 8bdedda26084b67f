#!/usr/bin/env python3
"""Run the tests of a test list on the simulator and judge each one."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
DEFAULT_FILES = "rtl/hn.f"
DEFAULT_TIMEOUT = 600
OPTION_KEYS = {"files", "random", "known", "timeout", "args", "cases"}
NAME_PATTERN = re.compile(r"[A-Za-z_][A-Za-z0-9_]*$")


class ListError(Exception):
    pass


@dataclass
class Test:
    name: str
    top: str
    module: str
    seed: int
    files: list = field(default_factory=list)
    random: str = ""
    known: str = ""
    timeout: int = DEFAULT_TIMEOUT
    args: list = field(default_factory=list)
    cases: str = ""
    where: str = ""

    @property
    def cocotb(self):
        return self.module != "-"


@dataclass
class Outcome:
    test: Test
    passed: bool
    detail: str
    seconds: float


def parse_list(path):
    tests = []
    names = set()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        where = f"{path}:{number}"
        try:
            words = shlex.split(line, comments=True)
        except ValueError as error:
            raise ListError(f"{where}: {error}") from None
        if not words:
            continue
        if len(words) < 4:
            raise ListError(f"{where}: expected name, top, module and seed")
        name, top, module, seed = words[:4]
        if not NAME_PATTERN.match(name) or name in names:
            raise ListError(f"{where}: bad or repeated test name '{name}'")
        if not NAME_PATTERN.match(top):
            raise ListError(f"{where}: bad top '{top}'")
        if module != "-" and not re.match(r"[A-Za-z_][A-Za-z0-9_.]*$", module):
            raise ListError(f"{where}: bad cocotb module '{module}'")
        if not seed.isdigit():
            raise ListError(f"{where}: seed '{seed}' is not a number")
        test = Test(name, top, module, int(seed), where=where)
        test.files = DEFAULT_FILES.split(",")
        for word in words[4:]:
            key, equals, value = word.partition("=")
            if not equals or key not in OPTION_KEYS:
                raise ListError(f"{where}: unknown option '{word}'")
            if key == "files":
                test.files = [item for item in value.split(",") if item]
            elif key == "random":
                if not NAME_PATTERN.match(value):
                    raise ListError(f"{where}: bad module for random start '{value}'")
                test.random = value
            elif key == "known":
                if not value.strip():
                    raise ListError(f"{where}: a known issue needs its reason")
                test.known = value.strip()
            elif key == "timeout":
                if not value.isdigit():
                    raise ListError(f"{where}: timeout '{value}' is not a number")
                test.timeout = int(value)
            elif key == "args":
                test.args = shlex.split(value)
            elif key == "cases":
                try:
                    re.compile(value)
                except re.error as error:
                    raise ListError(f"{where}: bad cases pattern '{value}': {error}") from None
                test.cases = value
        names.add(name)
        tests.append(test)
    return tests


def cocotb_environment():
    """Settings that cocotb's VPI library needs, from the running Python's cocotb."""
    def config(*words):
        result = subprocess.run(
            [sys.executable, "-m", "cocotb_tools.config", *words],
            capture_output=True, text=True, check=False)
        if result.returncode != 0 or not result.stdout.strip():
            raise RuntimeError(
                f"cocotb is not usable from {sys.executable}: {result.stderr.strip()}")
        return result.stdout.strip()

    return {
        "PYGPI_PYTHON_BIN": config("--python-bin"),
        "GPI_USERS": config("--libpython") + ";" + config("--pygpi-entry-point"),
    }


def netlist_files(test, netlist):
    """The test's files with the RTL of the build replaced by the netlist's list."""
    if DEFAULT_FILES not in test.files:
        raise FileNotFoundError(f"{test.name} does not read {DEFAULT_FILES}, so no netlist can stand in")
    return [netlist if item == DEFAULT_FILES else item for item in test.files]


def source_words(test):
    words = []
    wrapper = f"dv/tb/{test.top}.sv"
    listed = set()
    for item in test.files:
        if not (REPO / item).is_file():
            raise FileNotFoundError(f"{item} does not exist")
        words += ["-f", item] if item.endswith(".f") else [item]
        listed.add(item)
    if wrapper not in listed and (REPO / wrapper).is_file():
        words.append(wrapper)
    return words


def command(template, **fields):
    words = []
    for word in shlex.split(template):
        if word.startswith("{") and word.endswith("}") and word[1:-1] in fields:
            value = fields[word[1:-1]]
            words += value if isinstance(value, list) else [str(value)]
        else:
            words.append(word.format(**{k: v for k, v in fields.items()
                                        if not isinstance(v, list)}))
    return words


def judge_results(path):
    """Return (passed, detail) from a cocotb results file."""
    if not path.is_file():
        return False, "no results file"
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError as error:
        return False, f"results file unreadable: {error}"
    cases = root.findall(".//testcase")
    if not cases:
        return False, "results file holds no test"
    failed = [case.get("name", "?") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    skipped = sum(1 for case in cases if case.find("skipped") is not None)
    ran = len(cases) - skipped
    if failed:
        return False, f"{len(failed)} of {len(cases)} failed: {', '.join(failed)}"
    if ran == 0:
        return False, f"all {len(cases)} skipped"
    note = f", {skipped} skipped" if skipped else ""
    return True, f"{ran} passed{note}"


def run(test, options, gpi_environment):
    start = time.monotonic()
    out = options.build_dir / test.name
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    log_path = out / "sim.log"
    results = out / "results.xml"

    try:
        if options.netlist:
            test.files = netlist_files(test, options.netlist)
        sources = source_words(test)
    except FileNotFoundError as error:
        return Outcome(test, False, str(error), 0.0)

    init = []
    if test.random and not options.netlist:
        init = command(options.random_init, seed=test.seed, module=test.random)
    args = test.args + (shlex.split(options.netlist_args) if options.netlist else [])
    template = options.sim_cocotb if test.cocotb else options.sim_sv
    argv = command(template, sources=sources, top=test.top, seed=test.seed,
                   init=init, args=args)

    environment = dict(os.environ)
    if test.cocotb:
        paths = [str(REPO / "dv" / "tests"), str(REPO / "dv")]
        if environment.get("PYTHONPATH"):
            paths.append(environment["PYTHONPATH"])
        environment.update(gpi_environment)
        if test.cases:
            environment["COCOTB_TEST_FILTER"] = test.cases
        environment.update({
            "COCOTB_TEST_MODULES": test.module,
            "COCOTB_TOPLEVEL": test.top,
            "COCOTB_RANDOM_SEED": str(test.seed),
            "COCOTB_RESULTS_FILE": str(results.resolve()),
            "COCOTB_ANSI_OUTPUT": "0",
            "PYTHONPATH": os.pathsep.join(paths),
        })

    with log_path.open("w") as log:
        if options.netlist:
            log.write(f"netlist run: {options.netlist} in place of {DEFAULT_FILES}, every register "
                      f"from x (no random start), testbench probes of the RTL's inside off\n")
        if test.cases:
            log.write(f"cocotb tests matching {test.cases} only\n")
        log.write(shlex.join(argv) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(argv, cwd=REPO, env=environment, stdout=log,
                                       stderr=subprocess.STDOUT, start_new_session=True)
        except OSError as error:
            return Outcome(test, False, f"could not start the simulator: {error}",
                           time.monotonic() - start)
        try:
            code = process.wait(timeout=test.timeout)
        except subprocess.TimeoutExpired:
            # The simulator may have started helpers of its own, so end its whole group
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - start

    if code is None:
        return Outcome(test, False, f"timed out after {test.timeout} s", seconds)
    if test.cocotb:
        passed, detail = judge_results(results)
        if code != 0:
            return Outcome(test, False, f"simulator exit {code} (assertion or error), {detail}",
                           seconds)
        return Outcome(test, passed, detail, seconds)
    if code != 0:
        return Outcome(test, False, f"simulator exit {code} (assertion or error)", seconds)
    return Outcome(test, True, "exit 0", seconds)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", type=Path, required=True)
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--tests", default="", help="comma-separated names to run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--sim-sv", required=True, help="command for a self-checking testbench")
    parser.add_argument("--sim-cocotb", required=True, help="command for a cocotb test")
    parser.add_argument("--random-init", required=True, help="options for a random start state")
    parser.add_argument("--netlist", default="",
                        help=f"file list of a netlist that stands in for {DEFAULT_FILES}")
    parser.add_argument("--netlist-args", default="", help="simulator words for a netlist run")
    options = parser.parse_args()
    options.build_dir = options.build_dir.resolve()

    try:
        tests = parse_list(options.list)
    except (OSError, ListError) as error:
        print(f"test: {error}", file=sys.stderr)
        return 2

    if options.tests:
        wanted = [name for name in options.tests.split(",") if name]
        unknown = [name for name in wanted if name not in {t.name for t in tests}]
        if unknown:
            print(f"test: not in {options.list}: {', '.join(unknown)}", file=sys.stderr)
            return 2
        tests = [t for t in tests if t.name in wanted]

    if not tests:
        print(f"test: {options.list} lists no test")
        print("0 passed, 0 failed")
        return 0

    gpi_environment = {}
    if any(t.cocotb for t in tests):
        try:
            gpi_environment = cocotb_environment()
        except RuntimeError as error:
            print(f"test: {error}", file=sys.stderr)
            return 2

    options.build_dir.mkdir(parents=True, exist_ok=True)
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max(1, options.jobs)) as pool:
        futures = [pool.submit(run, test, options, gpi_environment) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            outcome = future.result()
            outcomes.append(outcome)
            test = outcome.test
            word = "PASS" if outcome.passed else ("KNOWN" if test.known else "FAIL")
            print(f"{word:5} {test.name:32} {outcome.seconds:7.1f} s  {outcome.detail}",
                  flush=True)
            log_path = options.build_dir / test.name / "sim.log"
            if not outcome.passed and log_path.is_file():
                print(f"      log: {log_path}", flush=True)

    passed = [o for o in outcomes if o.passed]
    failed = [o for o in outcomes if not o.passed and not o.test.known]
    known = [o for o in outcomes if not o.passed and o.test.known]
    for outcome in known:
        print(f"known issue {outcome.test.name}: {outcome.test.known}")
    for outcome in passed:
        if outcome.test.known:
            print(f"known issue {outcome.test.name} now passes: take its known= mark off")
    if known:
        print(f"{len(known)} listed known issues failed and do not count")
    print(f"test: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
