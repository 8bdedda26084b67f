#!/usr/bin/env python3
"""Apply each mutant of the table to its own copy of the RTL and run its catching test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from dataclasses import dataclass
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
TABLE = HERE / "table.tsv"
README = HERE / "README.rst"
BUILD_TOP = ("rtl/hn.f", "slh_hn_top")
MAX_WAIVERS = 2

KILLED = "killed"
SURVIVED = "survived"
NO_BUILD = "does not build"
LINE_GONE = "line gone"
TIMED_OUT = "timed out"
DID_NOT_RUN = "did not run"
REFERENCE_FAILS = "reference fails"
EQUIVALENT = "equivalent"
NOT_PROVED = "not proved"


@dataclass
class Mutant:
    id: str
    file: str
    line: int
    kind: str
    old: str
    new: str
    test: str
    fields: dict


@dataclass
class Result:
    name: str
    status: str
    detail: str
    seconds: float


# Table and waivers
def read_table(path):
    header = []
    columns = []
    mutants = []
    for text in path.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            header.append(text)
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            columns = fields
            continue
        row = dict(zip(columns, fields))
        mutants.append(Mutant(row["id"], row["file"], int(row["line"]), row["class"],
                              row["old"], row["new"], row["test"], row))
    return header, columns, mutants


def write_results(path, header, columns, mutants, results):
    lines = [line for line in header if line.startswith("#")]
    lines.append("\t".join(columns))
    for mutant in mutants:
        row = dict(mutant.fields)
        if mutant.id in results:
            row["result"] = results[mutant.id].status
        lines.append("\t".join(row.get(column, "-") for column in columns))
    path.write_text("\n".join(lines) + "\n")


def read_waivers(path):
    """Rows of the waiver table of the README: id and reason."""
    waivers = {}
    if not path.is_file():
        return waivers
    text = path.read_text()
    section = re.search(r"^Waivers\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text,
                        re.MULTILINE | re.DOTALL)
    if not section:
        return waivers
    for line in section.group(1).splitlines():
        match = re.match(r"^\s*(m\d+)\s+(\S.*)$", line)
        if match:
            waivers[match.group(1)] = match.group(2).strip()
    return waivers


# Test lists
def find_test(name, root=REPO):
    """Return (list, is_cocotb) of the test list line that names the test, or None."""
    lists = [root / "dv/tests/list.txt"] + sorted(root.glob("dv/units/*/list.txt"))
    for list_path in lists:
        for line in list_path.read_text().splitlines():
            words = line.split("#")[0].split()
            if words and words[0] == name:
                return list_path, len(words) > 2 and words[2] != "-"
    return None


# One run on its own copy of the tree
def make_copy(directory, commit):
    """Copy rtl/ and dv/ from the work tree, or from a commit when one is named."""
    shutil.rmtree(directory, ignore_errors=True)
    directory.mkdir(parents=True)
    if commit:
        archive = subprocess.run(["git", "-C", str(REPO), "archive", commit, "rtl", "dv"],
                                 capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", str(directory)], input=archive.stdout, check=True)
        return
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for folder in ("rtl", "dv"):
        shutil.copytree(REPO / folder, directory / folder, ignore=ignore)


def apply_mutant(directory, mutant):
    """Change exactly the mutant's line in the copy. Return an error text or None."""
    path = directory / mutant.file
    if not path.is_file():
        return f"{mutant.file} is gone"
    lines = path.read_text().split("\n")
    if mutant.line > len(lines) or lines[mutant.line - 1].strip() != mutant.old:
        return f"{mutant.file}:{mutant.line} no longer reads '{mutant.old}'"
    original = lines[mutant.line - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[mutant.line - 1] = indent + mutant.new
    path.write_text("\n".join(lines))
    return None


def builds(directory):
    file_list, top = BUILD_TOP
    result = subprocess.run(["slang", "-q", "-f", file_list, "--top", top], cwd=directory,
                            capture_output=True, text=True, check=False)
    first_error = next((line for line in (result.stdout + result.stderr).splitlines()
                        if "error" in line), "")
    return result.returncode == 0, first_error.strip()


def run_test(directory, test, options):
    """Run one test of the copy. Return its status."""
    found = find_test(test, directory)
    if not found:
        return DID_NOT_RUN, f"{test} is in no test list of the copy"
    list_path, cocotb = found
    out = directory / "out"
    argv = [options.python, str(directory / "dv" / "run_test.py"),
            "--list", str(list_path), "--build-dir", str(out), "--tests", test,
            "--jobs", "1", "--sim-sv", options.sim_sv, "--sim-cocotb", options.sim_cocotb,
            "--random-init", options.random_init]
    result = subprocess.run(argv, cwd=directory, capture_output=True, text=True, check=False)
    (directory / "run.log").write_text(result.stdout + result.stderr)
    verdict = next((line for line in result.stdout.splitlines()
                    if re.match(rf"^(PASS|FAIL|KNOWN)\s+{test}\s", line)), "")
    detail = re.sub(rf"^\S+\s+{test}\s+[\d.]+ s\s+", "", verdict).strip()
    results_file = out / test / "results.xml"
    ran = results_file.is_file() and "<testcase" in results_file.read_text()

    if verdict.startswith("PASS") and result.returncode == 0:
        return SURVIVED, detail
    if not verdict:
        return DID_NOT_RUN, (result.stderr.strip().splitlines() or ["no verdict"])[-1]
    if "timed out" in detail:
        return TIMED_OUT, detail
    # A cocotb test that wrote no test case never started, so nothing was checked
    if cocotb and not ran:
        return DID_NOT_RUN, detail
    return KILLED, detail


def run_proof(directory, proof, options):
    """Run an equivalence proof (eqy, or a miter for sby) of the copy against its gold."""
    environment = None
    if proof.endswith(".sby"):
        # Every task runs, each in a folder of its own beside the proof, whose
        # files are named relative to that folder. ABC can hang on a long TMPDIR.
        argv = ["sby", "-f", Path(proof).name]
        folder = (directory / proof).parent
        environment = dict(os.environ, TMPDIR="/tmp")
    else:
        argv = ["eqy", "-f", "-j", str(options.jobs), "-d", str(directory / "eqy"),
                str(directory / proof)]
        folder = directory
    result = subprocess.run(argv, cwd=folder, env=environment, capture_output=True, text=True,
                            check=False)
    (directory / "run.log").write_text(result.stdout + result.stderr)
    last = (result.stdout.strip().splitlines() or ["no output"])[-1]
    return (EQUIVALENT if result.returncode == 0 else NOT_PROVED), last.strip()


def is_proof(test):
    return test.endswith((".eqy", ".sby"))


def catcher_exists(test):
    if is_proof(test):
        return (REPO / test).is_file()
    return find_test(test) is not None


def run_reference(test, options):
    start = time.monotonic()
    directory = options.build_dir / f"reference_{test}"
    make_copy(directory, options.commit)
    status, detail = run_test(directory, test, options)
    passed = status == SURVIVED
    return Result(test, "passes" if passed else "fails", detail, time.monotonic() - start)


def run_mutant(mutant, options):
    start = time.monotonic()
    directory = options.build_dir / mutant.id
    make_copy(directory, options.commit)
    if is_proof(mutant.test):
        # A proof may read the unchanged RTL as its gold design
        shutil.copytree(directory / "rtl", directory / "gold" / "rtl")
    error = apply_mutant(directory, mutant)
    if error:
        return Result(mutant.id, LINE_GONE, error, time.monotonic() - start)
    built, message = builds(directory)
    if not built:
        return Result(mutant.id, NO_BUILD, message, time.monotonic() - start)
    if is_proof(mutant.test):
        status, detail = run_proof(directory, mutant.test, options)
    else:
        status, detail = run_test(directory, mutant.test, options)
    return Result(mutant.id, status, detail, time.monotonic() - start)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--ids", default="", help="comma-separated mutant ids to run")
    parser.add_argument("--table", type=Path, default=TABLE,
                        help="the table to read, and to record into with --record")
    parser.add_argument("--commit", default="",
                        help="take the RTL and tests from this commit instead of the work tree")
    parser.add_argument("--record", action="store_true",
                        help="write the results into the result column of the table")
    parser.add_argument("--sim-sv", required=True)
    parser.add_argument("--sim-cocotb", required=True)
    parser.add_argument("--random-init", required=True)
    options = parser.parse_args()
    options.build_dir = options.build_dir.resolve()
    options.python = sys.executable

    table = options.table.resolve()
    header, columns, mutants = read_table(table)
    if options.ids:
        wanted = [name for name in options.ids.split(",") if name]
        unknown = sorted(set(wanted) - {mutant.id for mutant in mutants})
        if unknown:
            print(f"mutants: not in {table.name}: {', '.join(unknown)}", file=sys.stderr)
            return 2
        mutants = [mutant for mutant in mutants if mutant.id in wanted]
    waivers = read_waivers(README)
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers in {README.name}, at most {MAX_WAIVERS}",
              file=sys.stderr)
        return 2
    missing = sorted({mutant.test for mutant in mutants if not catcher_exists(mutant.test)})
    if missing:
        print(f"mutants: catching tests or proofs not found: {', '.join(missing)}", file=sys.stderr)
        return 2

    # The real RTL must pass every catching test, or no kill means anything
    options.build_dir.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    tests = sorted({mutant.test for mutant in mutants if not is_proof(mutant.test)})
    results = {}
    references = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, options.jobs)) as pool:
        reference_jobs = [pool.submit(run_reference, test, options) for test in tests]
        mutant_jobs = {pool.submit(run_mutant, mutant, options): mutant for mutant in mutants}
        for job in concurrent.futures.as_completed(reference_jobs):
            result = job.result()
            references[result.name] = result
            print(f"reference {result.name:28} {result.status:8} {result.seconds:6.1f} s  "
                  f"{result.detail}", flush=True)
        for job in concurrent.futures.as_completed(mutant_jobs):
            result = job.result()
            mutant = mutant_jobs[job]
            if not is_proof(mutant.test) and references[mutant.test].status != "passes":
                result.status = REFERENCE_FAILS
            results[mutant.id] = result
            print(f"{mutant.id:4} {mutant.test:28} {result.status:15} {result.seconds:6.1f} s  "
                  f"{result.detail}", flush=True)

    summary = options.build_dir / "results.tsv"
    with summary.open("w") as out:
        out.write("id\ttest\tresult\tseconds\tdetail\n")
        for mutant in mutants:
            result = results[mutant.id]
            out.write(f"{mutant.id}\t{mutant.test}\t{result.status}\t{result.seconds:.1f}\t"
                      f"{result.detail}\n")
    if options.record:
        all_header, all_columns, all_mutants = read_table(table)
        write_results(table, all_header, all_columns, all_mutants, results)

    # Verdict
    failed = []
    for mutant in mutants:
        status = results[mutant.id].status
        if status in (KILLED, EQUIVALENT):
            continue
        if mutant.id in waivers and status in (SURVIVED, TIMED_OUT):
            print(f"{mutant.id} {status}, waived: {waivers[mutant.id]}")
            continue
        failed.append(mutant.id)
    counts = {}
    for result in results.values():
        counts[result.status] = counts.get(result.status, 0) + 1
    print(f"mutants: {', '.join(f'{count} {status}' for status, count in sorted(counts.items()))}"
          f" in {time.monotonic() - start:.0f} s, results in {summary}")
    if failed:
        print(f"mutants: not killed and not waived: {', '.join(failed)}")
    print(f"mutants: {len(mutants) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
