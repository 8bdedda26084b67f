#!/usr/bin/env python3
"""Draw mutant lines from the hn build with shuf over the whole pool of each class."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent.parent
FILE_LIST = "rtl/hn.f"
TOP = "slh_hn_top"
TABLE = Path(__file__).resolve().parent / "table.tsv"
PER_CLASS = 15
SEED = 20261220
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "result"]
HEADER = ("# Deliberate test bugs: each row is one fault applied to a copy of the RTL "
          "for the mutant check, never to the product.")

# Catching test of each file, the one that runs it most directly
TESTS = {
    "rtl/common/slh_rst_sync.sv": "test_reset",
    "rtl/common/slh_fifo.sv": "test_backpressure",
    "rtl/common/slh_rr_arb.sv": "test_latency_random",
    "rtl/common/slh_class_arb.sv": "class_arb_unit",
    "rtl/common/slh_age_matrix.sv": "class_arb_unit",
    "rtl/common/slh_ram_sp.sv": "memory_random",
    "rtl/port/slh_cluster_wb.sv": "test_latency_random",
    "rtl/port/slh_cluster_port.sv": "test_cluster_requests",
    "rtl/port/slh_io_wdata.sv": "test_axi_bursts",
    "rtl/port/slh_io_rdata.sv": "test_axi_bursts",
    "rtl/port/slh_io_split.sv": "test_axi_bursts",
    "rtl/port/slh_io_offer.sv": "test_axi_bursts",
    "rtl/port/slh_io_port.sv": "test_axi_bursts",
    "rtl/adm/slh_tdma.sv": "test_reclamation",
    "rtl/adm/slh_region.sv": "test_regions",
    "rtl/regs/slh_regs.sv": "test_regions",
    "rtl/regs/slh_monitor.sv": "test_monitors",
    "rtl/regs/slh_logs.sv": "test_monitors_logs",
    "rtl/core/slh_coh_table.sv": "lookup_small",
    "rtl/core/slh_filter.sv": "lookup_small",
    "rtl/core/slh_slc_tags.sv": "lookup_small",
    "rtl/core/slh_lookup_store.sv": "lookup_small",
    "rtl/core/slh_lookup.sv": "lookup_small",
    "rtl/core/slh_tracker_chain.sv": "test_latency_random",
    "rtl/core/slh_tracker_decide.sv": "test_cluster_requests",
    "rtl/core/slh_tracker_reply.sv": "test_cluster_requests",
    "rtl/core/slh_tracker_entry.sv": "test_latency_random",
    "rtl/core/slh_tracker_entry_sources.sv": "test_latency_random",
    "rtl/core/slh_tracker_entry_back_inval.sv": "test_latency_random",
    "rtl/core/slh_tracker_entry_outcome.sv": "test_latency_random",
    "rtl/core/slh_tracker_entry_requests.sv": "test_latency_random",
    "rtl/core/slh_tracker_entry_data.sv": "test_latency_random",
    "rtl/core/slh_tracker_entry_response.sv": "test_latency_random",
    "rtl/core/slh_tracker.sv": "test_latency_random",
    "rtl/core/slh_snoop.sv": "test_latency_random",
    "rtl/core/slh_slc_data.sv": "memory_random",
    "rtl/core/slh_mem_port.sv": "memory_random",
    "rtl/core/slh_mem_reads.sv": "memory_random",
    "rtl/core/slh_mem_persist.sv": "memory_random",
    "rtl/maint/slh_maint_regs.sv": "test_maint_commands",
    "rtl/maint/slh_maint_source.sv": "test_maint_ranges",
    "rtl/maint/slh_maint.sv": "test_maint_line_states",
    "rtl/top/slh_hn_top.sv": "test_latency_random",
    "rtl/top/slh_home_core.sv": "test_latency_random",
}

CONTROL_NAMES = re.compile(r"state|valid|ready|credit|ptr|head|tail|count|pending|busy")
DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|parameter|"
    r"typedef|input|output|inout|import|function|endfunction|task|endtask|module|endmodule|"
    r"automatic|[A-Za-z_]\w*_[te])\b")
LVALUE = re.compile(r"^(?:assign\s+)?(?:\{[^}]*\}|[A-Za-z_]\w*(?:\s*\[[^\]]*\])*"
                    r"(?:\.[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*)$")
LABEL = re.compile(r"^\s*(?:default|[A-Za-z_][\w']*(?:\s*,\s*[A-Za-z_][\w']*)*)\s*:(?!:)\s*")


# Source walk
def shipped_files():
    """Files of the build whose module sits under its top, packages and includes left out."""
    modules = {}
    for line in (REPO / FILE_LIST).read_text().splitlines():
        word = line.split("//")[0].strip()
        if not word or word.startswith("+") or word.startswith("-"):
            continue
        if word.endswith("_pkg.sv") or word.endswith(".svh"):
            continue
        text = (REPO / word).read_text()
        name = re.search(r"^module\s+(\w+)", text, re.MULTILINE)
        if name:
            modules[name.group(1)] = (word, re.findall(r"^\s*(slh_\w+)\s*(?:#|\w+\s*\()",
                                                       text, re.MULTILINE))
    reached = []
    queue = [TOP]
    while queue:
        name = queue.pop(0)
        if name in reached or name not in modules:
            continue
        reached.append(name)
        queue += modules[name][1]
    return [path for name, (path, _) in modules.items() if name in reached]


def logic_lines(path):
    """Yield (number, text, code) for lines of logic outside ports, checks and macro-only code."""
    in_header = False
    in_checks = False
    skip_depth = 0
    depth = 0
    for number, text in enumerate((REPO / path).read_text().splitlines(), 1):
        code = text.split("//")[0].rstrip()
        stripped = code.strip()
        directive = re.match(r"`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", stripped)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                depth += 1
                if skip_depth == 0 and name in ("SLH_IHP_SRAM", "SLH_ASSERTS_ON", "SYNTHESIS"):
                    skip_depth = depth if word == "ifdef" else 0
            elif word in ("else", "elsif") and skip_depth == depth:
                skip_depth = 0
            elif word == "endif":
                if skip_depth == depth:
                    skip_depth = 0
                depth -= 1
            continue
        if re.match(r"\s*module\b", stripped):
            in_header = True
            in_checks = False
        if in_header:
            if re.match(r"^\);", stripped):
                in_header = False
            continue
        if re.match(r"\s*//\s*Checks\b", text):
            in_checks = True
        if in_checks or skip_depth or not stripped:
            continue
        if stripped.startswith("`") or DECLARATION.match(code):
            continue
        yield number, text, code


# Statement shapes
def top_level_positions(code, start=0):
    """Indexes of characters of code at bracket depth zero."""
    level = 0
    for index in range(start, len(code)):
        char = code[index]
        if char in "([{":
            level += 1
        elif char in ")]}":
            level -= 1
        elif level == 0:
            yield index


def find_assignment(code):
    """Return (lhs_end, op, rhs_start) of the first assignment of code, or None."""
    body_start = 0
    label = LABEL.match(code)
    if label and not re.match(r"\s*assign\b", code):
        body_start = label.end()
    for index in top_level_positions(code, body_start):
        char = code[index]
        if char not in "<=|&+-^":
            continue
        two = code[index:index + 2]
        if two in ("<=", "|=", "&=", "+=", "-=", "^="):
            op = two
        elif char == "=" and code[index - 1] not in "=!<>" and code[index + 1:index + 2] != "=":
            op = "="
        else:
            continue
        lhs = code[body_start:index].strip()
        if not LVALUE.match(lhs):
            return None
        return index, op, index + len(op)
    return None


def condition_span(code):
    """Span of the condition inside if ( ... ) on this line, or None."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    level = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            level += 1
        elif code[index] == ")":
            level -= 1
            if level == 0:
                return match.end(), index, True
    return match.end(), len(code), False


# Enumerations, so that a stuck value of an enum stays one of its members
def enum_knowledge():
    """Members of every enum, and the enum type of each name declared with one, by file."""
    members = {}
    declared = {}
    sources = {str(path.relative_to(REPO)): re.sub(r"//[^\n]*", "", path.read_text())
               for path in sorted((REPO / "rtl").rglob("*.sv"))}
    for text in sources.values():
        for body, name in re.findall(r"typedef\s+enum\b[^{]*\{([^}]*)\}\s*(\w+)\s*;", text):
            members[name] = [item.split("=")[0].strip() for item in body.split(",") if item.strip()]
    for path, text in sources.items():
        scope = "package" if path.endswith("_pkg.sv") else path
        for type_name in members:
            pattern = rf"\b{type_name}\s+(?:\[[^\]]*\]\s*)*([A-Za-z_]\w*)"
            for variable in re.findall(pattern, text):
                declared.setdefault(scope, {}).setdefault(variable, type_name)
    return members, declared


def enum_of(path, name, value):
    for type_name, names in ENUM_MEMBERS.items():
        if value in names:
            return type_name
    for scope in (path, "package"):
        if name in ENUM_DECLARED.get(scope, {}):
            return ENUM_DECLARED[scope][name]
    return None


ENUM_MEMBERS, ENUM_DECLARED = enum_knowledge()


# Operators, tried in this order on the part of the line that holds logic. A
# match inside an index or part-select is passed over, so widths stay as they are.
def outside_brackets(text):
    inside = set()
    level = 0
    for index, char in enumerate(text):
        if char == "[":
            level += 1
        elif char == "]":
            level -= 1
        elif level:
            inside.add(index)
    return inside


def replace_first(pattern, replacement):
    def operator(text):
        inside = outside_brackets(text)
        for match in re.finditer(pattern, text):
            if match.start() in inside:
                continue
            return text[:match.start()] + match.expand(replacement) + text[match.end():]
        return None
    return operator


def drop_first(pattern):
    return replace_first(pattern, "")


def flip_ternary(text):
    positions = [i for i in top_level_positions(text) if text[i] == "?"]
    if len(positions) != 1:
        return None
    start = len(text) - len(text.lstrip())
    condition = text[start:positions[0]].strip()
    return text[:start] + f"!({condition}) " + text[positions[0]:]


def swap_constant(text):
    if re.fullmatch(r"\s*'0\s*;?\s*", text):
        return text.replace("'0", "'1", 1)
    if re.fullmatch(r"\s*'1\s*;?\s*", text):
        return text.replace("'1", "'0", 1)
    return None


ONE = r"(?=\s*(?:\d*'[bdh]1|[A-Za-z_]\w*'\(1\)|1)(?![\w'(]))"

OPERATORS = [
    ("==", replace_first(r"==", "!=")),
    ("!=", replace_first(r"!=", "==")),
    ("&&", replace_first(r"&&", "||")),
    ("||", replace_first(r"\|\|", "&&")),
    ("<=", replace_first(r"<=", "<")),
    (">=", replace_first(r">=", ">")),
    ("<", replace_first(r"(?<![<-])<(?![<=])", "<=")),
    (">", replace_first(r"(?<![>-])>(?![>=])", ">=")),
    ("+1", replace_first(r"\+" + ONE, "-")),
    ("-1", replace_first(r"-" + ONE, "+")),
    ("1'b1", replace_first(r"1'b1", "1'b0")),
    ("1'b0", replace_first(r"1'b0", "1'b1")),
    ("!", drop_first(r"!(?!=)")),
    ("~", drop_first(r"~")),
    ("&", replace_first(r"(?<![&'])&(?![&=])", "|")),
    ("|", replace_first(r"(?<![|'])\|(?![|=])", "&")),
    ("?:", flip_ternary),
    ("'0/'1", swap_constant),
]


def target_name(lhs):
    target = re.sub(r"^\s*(assign\s+)?", "", LABEL.sub("", lhs, count=1)).strip()
    return target, re.sub(r"\[[^\]]*\]", "", target).split(".")[-1].strip()


def mutate(path, code):
    """Return (class, new code) for one line of logic, or None where no operator applies."""
    if re.match(r"\s*if\s*\(\s*!\s*rst_ni\s*\)", code):
        return None
    condition = condition_span(code)
    if condition:
        start, end, closed = condition
        part = code[start:end]
        for _, operator in OPERATORS:
            new = operator(part)
            if new is not None and new != part:
                return "control", code[:start] + new + code[end:]
        if not closed:
            return None
        return "control", code[:start] + f"!({part})" + code[end:]

    assignment = find_assignment(code)
    if not assignment:
        return None
    lhs_end, op, rhs_start = assignment
    lhs = code[:lhs_end]
    rhs = code[rhs_start:]
    target, name = target_name(lhs)
    if name.startswith("unused"):
        return None
    control = ("?" in rhs and ":" in rhs) or re.search(r"\bcase\b", code) or \
        CONTROL_NAMES.search(name)
    kind = "control" if control else "data"
    for _, operator in OPERATORS:
        new = operator(rhs)
        if new is not None and new != rhs:
            return kind, lhs + code[lhs_end:rhs_start] + new

    # A whole statement on this line: a register keeps its value, an enum takes
    # another member and any other wire is stuck at zero
    if not rhs.rstrip().endswith(";") or op not in ("<=", "="):
        return None
    if op == "<=":
        return kind, f"{lhs}{op} {target};"
    value = rhs.strip().rstrip(";").strip()
    enum = enum_of(path, name, value)
    if enum:
        others = [member for member in ENUM_MEMBERS[enum] if member != value]
        return kind, f"{lhs}{op} {others[0]};"
    return kind, f"{lhs}{op} '0;"


def pool(files=None):
    candidates = {"control": [], "data": []}
    for path in shipped_files():
        if files and path not in files:
            continue
        for number, text, code in logic_lines(path):
            result = mutate(path, code)
            if result is None:
                continue
            kind, new_code = result
            new_text = new_code + text[len(code):]
            candidates[kind].append((path, number, text.strip(), new_text.strip()))
    return candidates


def shuffle(rows, count, seed):
    """Draw count rows with shuf, from a byte stream fixed by the seed."""
    # A repeating source such as yes(1) makes shuf pick rows close together, so
    # we take AES in counter mode over zeros, keyed by the seed
    source = (f"openssl enc -aes-256-ctr -md sha256 -pass pass:{seed} -nosalt "
              "</dev/zero 2>/dev/null")
    lines = [f"{path}\t{number}" for path, number, _, _ in rows]
    result = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<({source})"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    drawn = set(result.stdout.split("\n"))
    return [row for row in rows if f"{row[0]}\t{row[1]}" in drawn]


def read_table():
    rows = []
    if TABLE.is_file():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with TABLE.open("w") as out:
        out.write(HEADER + "\n")
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--count", type=int, default=PER_CLASS, help="rows drawn per class")
    parser.add_argument("--add", action="store_true",
                        help="append a later draw to the table, leaving its rows alone")
    parser.add_argument("--list", action="store_true", help="print the pools and stop")
    parser.add_argument("--under", help="draw only from the files under this folder, for a unit's share")
    parser.add_argument("--files", nargs="+", metavar="PATH",
                        help="draw only from these files, for rows on new logic")
    options = parser.parse_args()

    candidates = pool(options.files)
    if options.under:
        folder = options.under.rstrip("/") + "/"
        candidates = {kind: [row for row in rows if row[0].startswith(folder)]
                      for kind, rows in candidates.items()}
    if options.list:
        for kind, rows in candidates.items():
            for path, number, old, new in rows:
                print(f"{kind}\t{path}:{number}\t{old}\t=>\t{new}")
        print(f"control {len(candidates['control'])}, data {len(candidates['data'])}",
              file=sys.stderr)
        return 0

    unmapped = sorted({row[0] for rows in candidates.values() for row in rows} - set(TESTS))
    if unmapped:
        print(f"no catching test for {', '.join(unmapped)}: add them to TESTS", file=sys.stderr)
        return 1

    table = read_table()
    if table and not options.add:
        print(f"{TABLE} already holds a draw: later draws only add rows (--add, new --seed)",
              file=sys.stderr)
        return 1
    taken = {(row["file"], int(row["line"])) for row in table}
    next_id = max((int(row["id"][1:]) for row in table), default=0) + 1

    for kind in ("control", "data"):
        rows = [row for row in candidates[kind] if (row[0], row[1]) not in taken]
        for path, number, old, new in shuffle(rows, options.count, options.seed):
            table.append({"id": f"m{next_id:02d}", "file": path, "line": number, "class": kind,
                          "old": old, "new": new, "test": TESTS[path], "result": "-"})
            next_id += 1

    write_table(table)
    print(f"{TABLE}: {len(table)} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
