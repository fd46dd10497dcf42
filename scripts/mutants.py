#!/usr/bin/env python3
# RTL mutant draw and run

import argparse
import concurrent.futures
import fnmatch
import glob
import hashlib
import os
import random
import re
import select
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

# Units, their RTL and the test target that must catch a mutant there.
# A pattern that starts with "!" removes matching files from the unit.
UNITS = {
    "prim": (["rtl/prim/*.sv"], "test-prim"),
    "ecc": (["rtl/subch/hf_ecc_enc.sv", "rtl/subch/hf_ecc_check.sv"], "test-ecc"),
    "host": (
        ["rtl/host/hf_*.sv", "!rtl/host/hf_host.sv", "rtl/core/hf_pool_map.sv"],
        "test-host",
    ),
    "tracker": (["rtl/core/hf_tracker.sv", "rtl/core/hf_trk_*.sv"], "test-tracker"),
    "extent": (["rtl/core/hf_ext_mgr.sv"], "test-host"),
    "sched": (["rtl/subch/hf_sched*.sv"], "test-sched"),
    "retpath": (
        ["rtl/subch/hf_rdbuf*.sv", "rtl/subch/hf_rmw.sv", "rtl/core/hf_rsp_switch.sv"],
        "test-retpath",
    ),
    "errmgr": (["rtl/core/hf_err_*.sv"], "test-errmgr"),
    "corr": (["rtl/subch/hf_corr*.sv"], "test-corr"),
    "regs": (["rtl/core/hf_regs*.sv"], "test-regs"),
    "scrub": (["rtl/core/hf_scrubber.sv"], "test-scrub"),
    "sparing": (["rtl/core/hf_sparing.sv"], "test-sparing"),
    "subch": (["rtl/subch/hf_subch.sv"], "test-subch"),
}

# Build folders of each unit test target, below the build folder
TARGET_BUILDS = {
    "test-prim": ["prim"],
    "test-ecc": ["ecc"],
    "test-host": ["host"],
    "test-tracker": ["tracker"],
    "test-sched": ["sched", "sched_small"],
    "test-subch": ["subch"],
    "test-retpath": ["retpath"],
    "test-errmgr": ["errmgr"],
    "test-corr": ["corr"],
    "test-regs": ["regs"],
    "test-scrub": ["scrub"],
    "test-sparing": ["sparing"],
}

# Make variable of each unit target that selects one run (a test, a seed or both)
RUN_VARIABLES = {
    "test-prim": "PRIM_RUNS",
    "test-ecc": "ECC_RUNS",
    "test-host": "HOST_RUNS",
    "test-tracker": "TRACKER_RUNS",
    "test-retpath": "RETPATH_RUNS",
    "test-errmgr": "ERRMGR_RUNS",
    "test-corr": "CORR_RUNS",
    "test-regs": "REGS_RUNS",
    "test-scrub": "SCRUB_RUNS",
    "test-sparing": "SPARING_RUNS",
}
WHOLE_TARGET = "all"

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
KNOWN_SURVIVORS = ROOT / "dv" / "mutants" / "known_survivors.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "target", "run"]
WAIVER_COLUMNS = ["id", "reason", "proof"]
EQUIVALENT_COLUMNS = ["id", "eqy", "note"]
PROVE_TIMEOUT = 3600

# Outcomes of a row stopped by the system or the wall clock, which runs again alone
RETRIED = ("stopped", "timeout")

# Baseline time assumed for a unit whose baseline was not run. The sparing rows run
# about 800 processor seconds each, so 300 s gave a limit
# that a loaded machine could pass before the kill.
NO_BASELINE_TIME = 600
MAX_WAIVERS = 2

# Operators in their fixed order
OPERATORS = [
    "eq-to-ne",
    "ne-to-eq",
    "and-to-or",
    "or-to-and",
    "lt-to-le",
    "le-to-lt",
    "gt-to-ge",
    "ge-to-gt",
    "add-to-sub",
    "sub-to-add",
    "drop-not",
    "drop-lnot",
    "one-to-zero",
    "zero-to-one",
    "fill-one-to-zero",
    "fill-zero-to-one",
    "xor-to-or",
    "swap-ternary",
    "drop-term",
    "index-plus-one",
]

CONTROL_RE = re.compile(
    r"\b(if|else|case|casez|casex)\b|state|valid|vld|ready|rdy|enable|_en\b|\ben_|"
    r"gnt|grant|credit|busy|full|empty|count|cnt|ptr|pointer",
    re.IGNORECASE,
)

SKIP_START = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint",
    "genvar", "parameter", "localparam", "typedef", "input", "output", "inout",
    "import", "export", "module", "endmodule", "package", "endpackage", "interface",
    "endinterface", "function", "endfunction", "task", "endtask", "modport", "struct",
    "enum", "union", "always_ff", "always_comb", "always_latch", "always", "initial",
    "final", "generate", "endgenerate", "return", "automatic", "static", "var",
}
SKIP_ANYWHERE_RE = re.compile(
    r"\b(assert|assume|cover|rst_ni)\b|\$(fatal|error|warning|info|display|write)\b"
)
CONTINUED_START = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "genvar", "parameter",
    "localparam", "typedef", "input", "output", "inout", "import", "return",
}
DECLARATION_RE = re.compile(
    r"^\s*(?:\w+::)?\w+\s*(?:\[[^\]]*\]\s*)*\w+\s*(?:\[[^\]]*\]\s*)*"
    r"(?:,\s*\w+\s*(?:\[[^\]]*\]\s*)*)*;\s*$"
)
PARAM_OVERRIDE_RE = re.compile(r"^\s*\.[A-Z]\w*\s*\(")

TOKEN_RE = re.compile(
    r"""(?P<space>\s+)
      | (?P<comment>//.*|/\*)
      | (?P<string>"(?:\\.|[^"\\])*")
      | (?P<number>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ](?![\w'])|\d[\d_]*(?:\.\d+)?)
      | (?P<ident>[A-Za-z_$`][\w$]*)
      | (?P<op><<<=|>>>=|<<=|>>=|===|!==|==\?|!=\?|<->|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|->|::|\+:|-:|
               \+\+|--|\+=|-=|\*=|/=|&=|\|=|\^=|~&|~\||~\^|\^~|\*\*|'\{|.)
    """,
    re.VERBOSE,
)

OPENERS = {"(": ")", "[": "]", "{": "}", "'{": "}"}
CLOSERS = {")", "]", "}"}
OPERAND_END = {"ident", "number", "string"}


# Lexing

class Token:
    __slots__ = ("kind", "text", "start", "end", "depth", "group")

    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end
        self.depth = 0
        self.group = None


def tokenize(code):
    tokens = []
    pos = 0
    while pos < len(code):
        match = TOKEN_RE.match(code, pos)
        if match is None:
            break
        kind = match.lastgroup
        if kind == "comment":
            break
        if kind != "space":
            tokens.append(Token(kind, match.group(), match.start(), match.end()))
        pos = match.end()

    # Mark nesting depth and the enclosing bracket of each token
    stack = []
    for index, token in enumerate(tokens):
        if token.text in CLOSERS and stack:
            stack.pop()
        token.depth = len(stack)
        token.group = stack[-1] if stack else None
        if token.text in OPENERS:
            stack.append(index)
    return tokens


def range_groups(tokens):
    # Bracket groups that hold a part-select range
    groups = set()
    for token in tokens:
        if token.text in (":", "+:", "-:") and token.group is not None:
            if tokens[token.group].text == "[":
                groups.add(token.group)
    return groups


def is_binary(tokens, index):
    if index == 0:
        return False
    previous = tokens[index - 1]
    return previous.kind in OPERAND_END or previous.text in CLOSERS


def assignment_index(tokens):
    # The first depth-zero "<=" with no "=" before it is a nonblocking assignment
    for index, token in enumerate(tokens):
        if token.depth != 0:
            continue
        if token.text == "=":
            return None
        if token.text == "<=":
            return index
    return None


# Operators

def simple_swap(frm, to, binary_only=False, skip_ranges=False, skip_assign=False):
    def find(tokens, line):
        sites = []
        ranges = range_groups(tokens) if skip_ranges else set()
        assign = assignment_index(tokens) if skip_assign else None
        for index, token in enumerate(tokens):
            if token.text != frm or index == assign:
                continue
            if binary_only and not is_binary(tokens, index):
                continue
            if token.group in ranges:
                continue
            sites.append((token.start, token.end, to))
        return sites

    return find


def drop_unary(symbol):
    def find(tokens, line):
        sites = []
        for index, token in enumerate(tokens[:-1]):
            if token.text != symbol or is_binary(tokens, index):
                continue
            following = tokens[index + 1]
            if following.kind in ("ident", "number") or following.text == "(":
                sites.append((token.start, following.start, ""))
        return sites

    return find


def literal_swap(frm, to):
    def find(tokens, line):
        return [(t.start, t.end, to) for t in tokens if t.kind == "number" and t.text == frm]

    return find


def swap_ternary(tokens, line):
    sites = []
    for index, token in enumerate(tokens):
        if token.text != "?":
            continue
        depth = token.depth
        nested = 0
        colon = None
        for scan in range(index + 1, len(tokens)):
            other = tokens[scan]
            if other.depth < depth:
                break
            if other.depth != depth:
                continue
            if other.text == "?":
                nested += 1
            elif other.text == ":":
                if nested == 0:
                    colon = scan
                    break
                nested -= 1
        if colon is None or colon == index + 1:
            continue

        # Find where the else arm ends, give up if it runs past the line
        stop = None
        for scan in range(colon + 1, len(tokens)):
            other = tokens[scan]
            if other.depth < depth or (other.depth == depth and other.text in (",", ";")):
                stop = scan
                break
        if stop is None or stop == colon + 1:
            continue
        then_text = line[tokens[index + 1].start:tokens[colon - 1].end]
        else_text = line[tokens[colon + 1].start:tokens[stop - 1].end]
        sites.append(
            (tokens[index + 1].start, tokens[stop - 1].end, f"{else_text} : {then_text}")
        )
    return sites


def drop_term(tokens, line):
    sites = []
    for index, token in enumerate(tokens):
        if token.text not in ("&&", "||") or not is_binary(tokens, index):
            continue
        stops = {"||", "?", ":", ",", ";"} | ({"&&"} if token.text == "&&" else set())
        last = None
        for scan in range(index + 1, len(tokens)):
            other = tokens[scan]
            if other.depth < token.depth:
                break
            if other.depth == token.depth and other.text in stops:
                break
            last = scan
        if last is None or (scan == len(tokens) - 1 and last == scan):
            continue
        start = token.start
        while start > 0 and line[start - 1] == " ":
            start -= 1
        sites.append((start, tokens[last].end, ""))
    return sites


def index_plus_one(tokens, line):
    sites = []
    for index in range(1, len(tokens) - 2):
        opener, value, closer = tokens[index : index + 3]
        previous = tokens[index - 1]
        if opener.text != "[" or closer.text != "]":
            continue
        if not re.fullmatch(r"\d+", value.text):
            continue
        if previous.kind != "ident" and previous.text != "]":
            continue
        sites.append((value.start, value.end, str(int(value.text) + 1)))
    return sites


FINDERS = {
    "eq-to-ne": simple_swap("==", "!="),
    "ne-to-eq": simple_swap("!=", "=="),
    "and-to-or": simple_swap("&&", "||"),
    "or-to-and": simple_swap("||", "&&"),
    "lt-to-le": simple_swap("<", "<="),
    "le-to-lt": simple_swap("<=", "<", skip_assign=True),
    "gt-to-ge": simple_swap(">", ">="),
    "ge-to-gt": simple_swap(">=", ">"),
    "add-to-sub": simple_swap("+", "-", binary_only=True, skip_ranges=True),
    "sub-to-add": simple_swap("-", "+", binary_only=True, skip_ranges=True),
    "drop-not": drop_unary("~"),
    "drop-lnot": drop_unary("!"),
    "one-to-zero": literal_swap("1'b1", "1'b0"),
    "zero-to-one": literal_swap("1'b0", "1'b1"),
    "fill-one-to-zero": literal_swap("'1", "'0"),
    "fill-zero-to-one": literal_swap("'0", "'1"),
    "xor-to-or": simple_swap("^", "|", binary_only=True),
    "swap-ternary": swap_ternary,
    "drop-term": drop_term,
    "index-plus-one": index_plus_one,
}
assert list(FINDERS) == OPERATORS


def mutation_sites(line):
    tokens = tokenize(line)
    return {name: FINDERS[name](tokens, line) for name in OPERATORS}


def pick_mutation(seed, path, number, line):
    sites = mutation_sites(line)
    rng = random.Random(f"{seed}:{path}:{number}:{line.strip()}")
    order = list(OPERATORS)
    rng.shuffle(order)
    for name in order:
        if sites[name]:
            start, end, text = rng.choice(sites[name])
            return name, line[:start] + text + line[end:]
    return None, None


# Candidates

def unit_files(unit):
    patterns, _ = UNITS[unit]
    files = set()
    for pattern in patterns:
        if pattern.startswith("!"):
            files = {f for f in files if not fnmatch.fnmatch(f, pattern[1:])}
        else:
            found = glob.glob(pattern, root_dir=ROOT)
            files.update(f for f in found if (ROOT / f).is_file())
    return sorted(files)


def candidate_lines(path):
    lines = (ROOT / path).read_text().splitlines()
    repeats = {text for text in lines if lines.count(text) > 1}
    found = []
    in_comment = False
    in_header = False
    header_depth = 0
    header_paren = False
    cond_stack = []
    in_declaration = False
    in_sizing = False

    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        code = stripped.split("//")[0].strip()

        # Skip elaboration-time sizing functions, which only pick macro tiles
        if re.match(r"function\s+automatic\s+int\b", code):
            in_sizing = True
        if in_sizing:
            in_sizing = not code.startswith("endfunction")
            continue

        # Skip the rest of a declaration that spans lines
        if in_declaration:
            in_declaration = not code.endswith(";")
            continue

        # Skip block comments
        if in_comment:
            if "*/" in stripped:
                in_comment = False
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue

        # Track assertion blocks
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                cond_stack.append(word == "ifndef" and name == "SYNTHESIS")
            elif word == "endif" and cond_stack:
                cond_stack.pop()
            elif word in ("else", "elsif") and cond_stack:
                cond_stack[-1] = False
            continue
        if any(cond_stack):
            continue

        # Skip module headers and port lists
        first = re.match(r"[\w$`]+", stripped)
        first = first.group() if first else ""
        if first in ("module", "interface", "program"):
            in_header = True
            header_depth = 0
            header_paren = False
        if in_header:
            code = stripped.split("//")[0]
            for char in code:
                if char == "(":
                    header_depth += 1
                    header_paren = True
                elif char == ")":
                    header_depth -= 1
                elif char == ";" and header_depth == 0:
                    if header_paren or re.fullmatch(r"module\s+\w+\s*;", code):
                        in_header = False
            continue

        if not stripped or stripped.startswith("//") or stripped.startswith("`"):
            continue
        if first in SKIP_START or SKIP_ANYWHERE_RE.search(stripped):
            in_declaration = first in CONTINUED_START and not code.endswith(";")
            continue
        if DECLARATION_RE.match(stripped) or PARAM_OVERRIDE_RE.match(stripped):
            continue
        # Skip a line whose text recurs in its file, because a run could not find it once it moves
        if text in repeats:
            continue
        if not any(mutation_sites(text).values()):
            continue
        kind = "control" if CONTROL_RE.search(stripped.split("//")[0]) else "data"
        found.append((number, text, kind))
    return found


# Table

def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    return re.sub(r"\\(.)", lambda m: "\t" if m.group(1) == "t" else m.group(1), text)


def read_table(path):
    if not path.exists():
        return []
    rows = []
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"mutants: {path} does not start with the header {' '.join(COLUMNS)}")
    for text in lines[1:]:
        if not text.strip():
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: malformed row in {path}: {text[:60]}")
        row = dict(zip(COLUMNS, (unescape(f) for f in fields)))
        row["line"] = int(row["line"])
        if row["run"] != WHOLE_TARGET and row["target"] not in RUN_VARIABLES:
            sys.exit(f"mutants: {row['id']} names run {row['run']}, but {row['target']} has one run")
        rows.append(row)
    return rows


def append_rows(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    new_file = not path.exists() or path.stat().st_size == 0
    with path.open("a") as handle:
        if new_file:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(escape(str(row[c])) for c in COLUMNS) + "\n")


def read_waivers(path):
    if not path.exists():
        return {}
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != WAIVER_COLUMNS:
        sys.exit(f"mutants: {path} does not start with the header {' '.join(WAIVER_COLUMNS)}")
    waivers = {}
    for text in lines[1:]:
        if not text.strip():
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not fields[1].strip() or not fields[2].strip():
            sys.exit(f"mutants: waiver needs an id, a reason and a proof: {text[:60]}")
        waivers[fields[0]] = fields[1]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def read_known_survivors(path):
    # Survivors with neither a test nor a proof yet. They are not waivers: the summary names
    # each one, and the README lists them as known issues.
    if not path.exists():
        return {}
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != ["id", "reason"]:
        sys.exit(f"mutants: {path} does not start with the header id reason")
    known = {}
    for text in lines[1:]:
        if not text.strip():
            continue
        fields = text.split("\t")
        if len(fields) != 2 or not fields[1].strip():
            sys.exit(f"mutants: known survivor needs an id and a reason: {text[:60]}")
        known[fields[0]] = fields[1]
    return known


def read_equivalent(path):
    if not path.exists():
        return {}
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != EQUIVALENT_COLUMNS:
        sys.exit(f"mutants: {path} does not start with the header {' '.join(EQUIVALENT_COLUMNS)}")
    proofs = {}
    for text in lines[1:]:
        if not text.strip():
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not all(f.strip() for f in fields):
            sys.exit(f"mutants: equivalence row needs an id, an eqy file and a note: {text[:60]}")
        proofs[fields[0]] = fields[1]
    return proofs


# Draw

def random_source(seed, label, folder):
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"{label}.bin"
    blocks = []
    for counter in range(8192):
        blocks.append(hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest())
    path.write_bytes(b"".join(blocks))
    return path


def shuf_pick(items, count, source):
    if count <= 0 or not items:
        return []
    keys = [f"{path}\t{number}" for path, number in items]
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    chosen = set(result.stdout.splitlines())
    return [item for item, key in zip(items, keys) if key in chosen]


def share(total, weights):
    # Largest remainder split with at least one for every nonzero weight
    names = [n for n in weights if weights[n] > 0]
    quota = {n: 1 for n in names}
    rest = total - len(names)
    if rest < 0:
        sys.exit(f"mutants: {total} mutants cannot cover {len(names)} units")
    whole = sum(weights[n] for n in names)
    exact = {n: rest * weights[n] / whole for n in names}
    for name in names:
        quota[name] += int(exact[name])
    left = total - sum(quota.values())
    for name in sorted(names, key=lambda n: (int(exact[n]) - exact[n], n))[:left]:
        quota[name] += 1
    return quota


def split_kinds(quota, pools, control_total):
    room = {u: min(q, len(pools[u]["control"])) for u, q in quota.items()}
    control = {u: min(q // 2, room[u]) for u, q in quota.items()}

    # Give odd shares to control first, then any shortfall, until half are control
    for unit in sorted(quota):
        if sum(control.values()) < control_total and quota[unit] % 2 and control[unit] < room[unit]:
            control[unit] += 1
    for unit in sorted(quota):
        while sum(control.values()) < control_total and control[unit] < room[unit]:
            control[unit] += 1
    return {u: (control[u], quota[u] - control[u]) for u in quota}


def command_draw(args):
    table = Path(args.table)
    units = args.units.split(",") if args.units else list(UNITS)
    for unit in units:
        if unit not in UNITS:
            sys.exit(f"mutants: unknown unit {unit}")
    if shutil.which("shuf") is None:
        sys.exit("mutants: shuf is not on PATH")

    existing = read_table(table)
    taken = {(row["file"], row["old"].strip()) for row in existing}
    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)

    # Collect candidate lines
    pools = {}
    for unit in units:
        pools[unit] = {"control": [], "data": []}
        for path in unit_files(unit):
            for number, text, kind in candidate_lines(path):
                if (path, text.strip()) not in taken:
                    pools[unit][kind].append((path, number))
        print(
            f"mutants: {unit}: {len(unit_files(unit))} files, "
            f"{len(pools[unit]['control'])} control and {len(pools[unit]['data'])} data lines"
        )
    weights = {u: len(p["control"]) + len(p["data"]) for u, p in pools.items()}
    for unit, weight in weights.items():
        if weight == 0:
            print(f"mutants: {unit}: no candidate lines, skipped")

    # Split the count over units and kinds
    quota = share(args.count, weights)
    control_total = args.count // 2
    split = split_kinds(quota, pools, control_total)
    for unit, (control, data) in split.items():
        if data > len(pools[unit]["data"]):
            sys.exit(f"mutants: {unit} has only {len(pools[unit]['data'])} data lines")
        print(f"mutants: {unit}: drawing {control} control and {data} data")

    # Draw with shuf and pick each fault
    folder = Path(args.build)
    folder.mkdir(parents=True, exist_ok=True)
    rows = []
    for unit, counts in split.items():
        for kind, count in zip(("control", "data"), counts):
            source = random_source(args.seed, f"{unit}-{kind}", folder / "random")
            for path, number in shuf_pick(pools[unit][kind], count, source):
                text = (ROOT / path).read_text().splitlines()[number - 1]
                operator, new = pick_mutation(args.seed, path, number, text)
                row = {
                    "id": f"M{next_id:03d}",
                    "unit": unit,
                    "kind": kind,
                    "file": path,
                    "line": number,
                    "old": text,
                    "new": new,
                    "target": UNITS[unit][1],
                    "run": WHOLE_TARGET,
                }
                next_id += 1
                rows.append(row)
                print(f"mutants: {row['id']} {unit} {kind} {path}:{number} {operator}")
                print(f"    - {text.strip()}")
                print(f"    + {new.strip()}")
    append_rows(table, rows)
    print(f"mutants: {len(rows)} rows added to {table}")
    return 0


# Run

def tree_files():
    listing = []
    for extra in ([], ["--others", "--exclude-standard"]):
        result = subprocess.run(
            ["git", "-C", str(ROOT), "ls-files", "-z", *extra],
            capture_output=True,
            text=True,
        )
        if result.returncode != 0:
            sys.exit(f"mutants: git ls-files failed: {result.stderr.strip()}")
        listing += [f for f in result.stdout.split("\0") if f]
    return sorted(set(listing))


def copy_tree(files, source, target):
    if target.exists():
        shutil.rmtree(target)
    for name in files:
        origin = source / name
        if not origin.is_file():
            continue
        destination = target / name
        destination.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(origin, destination)


def is_binary_file(path):
    # Test binaries are the executables without a suffix
    return (
        path.is_file() and not path.is_symlink() and not path.suffix
        and os.access(path, os.X_OK)
    )


def write_wrapper(folder):
    # Wrap Verilator so that every call, its output and its exit status are recorded
    real = os.environ.get("VERILATOR") or shutil.which("verilator")
    if real is None:
        sys.exit("mutants: verilator is not on PATH")
    real = shutil.which(real) or real
    folder.mkdir(parents=True, exist_ok=True)
    wrapper = folder / "verilator"
    wrapper.write_text(
        "#!/bin/bash\n"
        'if [ -n "$MUTANT_BUILD_CALLS" ]; then echo "$*" >> "$MUTANT_BUILD_CALLS"; fi\n'
        f'if [ -z "$MUTANT_BUILD_STATE" ]; then exec "{real}" "$@"; fi\n'
        'echo start >> "$MUTANT_BUILD_STATE"\n'
        f'"{real}" "$@" 2>&1 | tee -a "$MUTANT_BUILD_STATE.log"\n'
        "status=${PIPESTATUS[0]}\n"
        'echo "exit $status" >> "$MUTANT_BUILD_STATE"\n'
        "exit $status\n"
    )
    wrapper.chmod(0o755)
    return wrapper


def write_object_cache(folder, store):
    # Wrap the compiler so that the Verilator runtime objects are compiled once per set of
    # flags. Every mutant build compiles the same runtime files again, and they cost more
    # than a small unit's own model.
    real = os.environ.get("VERILATOR") or shutil.which("verilator")
    result = subprocess.run(
        [real, "--getenv", "VERILATOR_ROOT"], capture_output=True, text=True
    )
    root = result.stdout.strip()
    if result.returncode != 0 or not root:
        sys.exit("mutants: verilator --getenv VERILATOR_ROOT failed")
    store.mkdir(parents=True, exist_ok=True)
    cache = folder / "objcache"
    cache.write_text(
        "#!/bin/sh\n"
        "# Runtime object cache of the mutant builds\n"
        f'store="{store}"\n'
        f'runtime="{Path(root).resolve() / "include"}"\n'
        "\n"
        "# Find the output and the source\n"
        'output=""\n'
        'previous=""\n'
        'for argument in "$@"; do\n'
        '  if [ "$previous" = "-o" ]; then output=$argument; fi\n'
        "  previous=$argument\n"
        "done\n"
        'case "$argument" in\n'
        '  "$runtime"/*.cpp) ;;\n'
        '  *) exec $MUTANT_OBJCACHE_NEXT "$@" ;;\n'
        "esac\n"
        'case "$output" in\n'
        "  *.o) ;;\n"
        '  *) exec $MUTANT_OBJCACHE_NEXT "$@" ;;\n'
        "esac\n"
        "\n"
        "# Key on the flags, with the mutant's own folder left out, and on the source\n"
        'key=$( { printf "%s\\n" "$@" | sed "s|$MUTANT_SOURCE|@|g"; cat "$argument"; } '
        "| sha256sum | cut -c1-40)\n"
        'depend="${output%.o}.d"\n'
        'if [ -f "$store/$key.o" ] && [ -f "$store/$key.d" ]; then\n'
        '  cp "$store/$key.d" "$depend" && cp "$store/$key.o" "$output" && exit 0\n'
        "fi\n"
        "\n"
        "# Compile and keep the object, renamed into place so that builds side by side never\n"
        "# copy half a file\n"
        '$MUTANT_OBJCACHE_NEXT "$@" || exit $?\n'
        'if [ -f "$depend" ]; then\n'
        '  cp "$depend" "$store/$key.d.$$" && mv "$store/$key.d.$$" "$store/$key.d"\n'
        '  cp "$output" "$store/$key.o.$$" && mv "$store/$key.o.$$" "$store/$key.o"\n'
        "fi\n"
        "exit 0\n"
    )
    cache.chmod(0o755)
    return cache


def run_target(copy, target, log, wrapper, timeout, build_jobs, memory, unit, calls=None,
               run=None):
    # Run a unit target on a copy and return its outcome, wall and processor seconds, and the
    # reason when the run was stopped or failed without a diagnostic
    state = log.with_suffix(".verilator")
    output = Path(f"{state}.log")
    state.unlink(missing_ok=True)
    output.unlink(missing_ok=True)
    env = dict(os.environ)
    env["PATH"] = f"{wrapper.parent}{os.pathsep}{env.get('PATH', '')}"
    env["MUTANT_BUILD_STATE"] = str(state)
    env["MUTANT_BUILD_CALLS"] = str(calls or "")
    env["MUTANT_SOURCE"] = str(copy)
    env["MUTANT_OBJCACHE_NEXT"] = os.environ.get("OBJCACHE") or (
        "ccache" if shutil.which("ccache") else ""
    )
    # Stop at the first failure even under a make -k that passes its flags down. Offer the
    # build to the kernel's OOM killer ahead of other work, because a stopped row runs again.
    command = [
        "sh",
        "-c",
        'echo 500 > /proc/self/oom_score_adj 2>/dev/null; exec "$@"',
        "sh",
        "make",
        "-S",
        "-C",
        str(copy),
        f"BUILD={copy / 'build'}",
        f"VERILATOR={wrapper}",
        f"JOBS={build_jobs}",
        "FAIL_FAST=1",
        f"OBJCACHE={wrapper.parent / 'objcache'}",
        # Compile each model as one file. A mutant changes the root header that every split
        # file includes, so split files only add header parses and precompiled headers.
        "VM_PARALLEL_BUILDS=0",
        target,
    ]
    if run is not None and run != WHOLE_TARGET:
        command.append(f"{RUN_VARIABLES[target]}={run}")

    # Wait for memory, then run
    ticket = memory.enter(unit, state, f"{copy.parent.name} {target}")
    started = time.monotonic()
    try:
        with log.open("w") as handle:
            process = subprocess.Popen(
                command, stdout=handle, stderr=subprocess.STDOUT, env=env,
                start_new_session=True,
            )
            ticket.session = process.pid
            status, cpu, peak = wait_child(process, time.monotonic() + timeout)
    finally:
        memory.leave(ticket)
    elapsed = time.monotonic() - started
    memory.learn(unit, peak)
    return (*judge(status, log, state, output), elapsed, cpu)


# Signs that the system stopped a build or a run: a kill signal reported by make, bash or
# the compiler driver (gcc's "internal compiler error: Killed (program cc1plus)" and
# "fatal error: Killed signal terminated program cc1plus"), or an allocation that failed
SYSTEM_STOP_RE = re.compile(
    r"\bKilled\b|\bTerminated\b|\bsignal (9|15)\b|Error 13[0-9]\b|Error 143\b|"
    r"internal compiler error|out of memory|[Cc]annot allocate memory|"
    r"memory exhausted|std::bad_alloc|Verilator (threw signal|internal fault|aborted)"
)
# A diagnostic of Verilator or the compiler on the design, as opposed to the generic lines
# that Verilator adds when its make step fails and its own internal errors
DIAGNOSTIC_RE = re.compile(
    r"^%(Error|Warning)(-\w+)?: (?!Command Failed|'make |Verilator (threw|internal|aborted)|"
    r"Internal Error)"
    r"|^\S+:\d+(:\d+)?: error: ",
    re.MULTILINE,
)


def judge(status, log, state, output):
    # Classify a finished run. Only a Verilator call that exited normally with a diagnostic
    # makes a no-build, and a run stopped by the system or the clock is never a kill.
    if status is None:
        return "timeout", "ran past the wall-clock limit"
    text = log.read_text(errors="replace")
    built = output.read_text(errors="replace") if output.exists() else ""
    exits = [
        int(line.split()[1]) for line in (state.read_text().splitlines() if state.exists() else [])
        if line.startswith("exit ")
    ]
    if status < 0:
        return "stopped", f"make was killed by signal {-status}"
    failed = [code for code in exits if code != 0]
    if any(code >= 128 for code in failed):
        return "stopped", f"verilator was killed by signal {max(failed) - 128}"
    for line in (text + built).splitlines():
        if SYSTEM_STOP_RE.search(line):
            return "stopped", f"the log reports: {line.strip()[:160]}"
    if failed:
        if DIAGNOSTIC_RE.search(built):
            return "no-build", ""
        return "stopped", f"verilator exited with {failed[0]} without a diagnostic"
    return ("survived" if status == 0 else "killed"), ""


def wait_child(process, deadline, cancel=None):
    # Wait for a child started in its own session and return its status, the processor
    # seconds of it and every descendant it waited for, and the peak resident bytes of the
    # session, sampled every 5 s. The status is None when the child was stopped at the
    # deadline or on cancel.
    stopped = False
    peak = 0
    polls = 0
    while True:
        pid, status, usage = os.wait4(process.pid, 0 if stopped else os.WNOHANG)
        if pid == process.pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            cpu = usage.ru_utime + usage.ru_stime
            peak = max(peak, usage.ru_maxrss * 1024)
            return (None if stopped else process.returncode), cpu, peak
        if polls % 25 == 0:
            peak = max(peak, session_memory(process.pid))
        polls += 1
        if not stopped and (time.monotonic() > deadline or (cancel is not None and cancel.is_set())):
            os.killpg(process.pid, signal.SIGTERM)
            stopped = True
            threading.Timer(10, kill_group, (process.pid,)).start()
            continue
        time.sleep(0.2)


def kill_group(pid):
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def prove(config, gold, gate, folder, timeout, jobs, cancel=None, makeflags=None):
    # Run eqy with the unmutated tree as gold and the mutated copy as gate. Given the flags
    # of a job server, eqy's make takes its jobs from it instead of a fixed count.
    if shutil.which("eqy") is None:
        return False, "eqy is not on PATH", 0.0
    if not (gold / config).is_file():
        return False, f"{config} is missing", 0.0
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    (folder / "gold").symlink_to(gold, target_is_directory=True)
    (folder / "gate").symlink_to(gate, target_is_directory=True)
    env = dict(os.environ)
    env.pop("MAKEFLAGS", None)
    if makeflags:
        env["MAKEFLAGS"] = makeflags
        command = ["eqy", "-f", "-d", "run", str(Path("gold") / config)]
    else:
        command = ["eqy", "-f", "-j", str(jobs), "-d", "run", str(Path("gold") / config)]
    deadline = time.monotonic() + timeout
    with (folder / "eqy.log").open("w") as handle:
        process = subprocess.Popen(
            command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT, env=env,
            start_new_session=True,
        )

        # Wait for eqy, and stop it at the time-out or when the caller cancels
        status, cpu, _ = wait_child(process, deadline, cancel)
    (folder / "cpu").write_text(f"{cpu:.1f}\n")
    if status is None:
        if cancel is not None and cancel.is_set():
            return False, "eqy stopped", cpu
        return False, f"eqy timed out after {timeout} s", cpu
    if status == 0 and (folder / "run" / "PASS").exists():
        return True, f"eqy PASS in {cpu:.0f} processor seconds", cpu
    return False, f"eqy exited with {status}, see {folder / 'eqy.log'}", cpu


def apply_row(path, row):
    # Replace the row's line in place and return its number, or None
    lines = path.read_text().splitlines(keepends=True) if path.exists() else []
    number = locate([text.rstrip("\n") for text in lines], row)
    if number is not None:
        lines[number - 1] = row["new"] + "\n"
        path.write_text("".join(lines))
    return number


def locate(lines, row):
    # Take the recorded line, or the old text where it now sits alone
    number = row["line"]
    if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    matches = [i + 1 for i, text in enumerate(lines) if text == row["old"]]
    return matches[0] if len(matches) == 1 else None


class JobSlots:
    """Slots of the calling make's job server, or unlimited without one."""

    def __init__(self):
        self.fifo = None
        self.makeflags = None
        self.own_free = True
        self.lock = threading.Lock()
        flags = os.environ.get("MAKEFLAGS", "")
        match = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        if match and Path(match.group(1)).exists():
            self.fifo = os.open(match.group(1), os.O_RDWR)

            # Keep only the job server for a make that should share it and nothing else
            slots = re.search(r"(?:^|\s)(-j\d+)", flags)
            self.makeflags = f"{slots.group(1) if slots else '-j'} {match.group(0)}"

    def take(self, cancel=None):
        # Take this script's own slot when it is free, or one from the job server. Poll
        # both, because a run that blocks on the job server alone can wait forever while
        # the own slot lies free. Give up with None when the caller cancels.
        if self.fifo is None:
            return b""
        while cancel is None or not cancel.is_set():
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return b""
            ready, _, _ = select.select([self.fifo], [], [], 0.2)
            if not ready:
                continue
            with self.lock:
                os.set_blocking(self.fifo, False)
                try:
                    token = os.read(self.fifo, 1)
                except BlockingIOError:
                    token = b""
                finally:
                    os.set_blocking(self.fifo, True)
            if token:
                return token
        return None

    def give(self, token):
        if token is None or self.fifo is None:
            return
        if token == b"":
            with self.lock:
                self.own_free = True
        else:
            os.write(self.fifo, token)


GIB = 1 << 30

# Expected peak memory of one mutant build, summed over its processes. Verilator stays
# resident while it runs the C++ compile, so the sparing testbench peaks at 5.4 GB in
# cc1plus plus 1.3 GB in Verilator, and the subchannel testbench at 2.7 GB in all. The
# other units stayed under 2 GB. A unit not listed starts at the default, and every
# unit's figure is raised to the largest peak seen in the run.
BUILD_PEAK = {
    "sparing": 7 * GIB,
    "subch": 3 * GIB,
}
DEFAULT_BUILD_PEAK = 2 * GIB

# Start anyway after this long when only other programs hold the memory, so that a small
# machine still runs. A build the system then kills is run again alone.
MEMORY_WAIT_LIMIT = 900


def available_memory():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) * 1024
    return 0


def session_memory(session):
    # Resident bytes of every process in a session
    total = 0
    page = os.sysconf("SC_PAGE_SIZE")
    for stat in glob.glob("/proc/[0-9]*/stat"):
        try:
            fields = Path(stat).read_text().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        if int(fields[3]) == session:
            total += int(fields[21]) * page
    return total


class Build:
    def __init__(self, need, state):
        self.need = need
        self.state = state
        self.session = None
        self.seen = 0

    def compiling(self):
        # Until its Verilator calls have ended, a build may still grow to its peak
        if not self.state.exists():
            return True
        lines = self.state.read_text().split()
        return lines.count("start") > lines.count("exit") or not lines

    def outstanding(self):
        # Memory the build is expected to take on top of what it holds now
        if not self.compiling():
            return 0
        if self.session is not None:
            self.seen = max(self.seen, session_memory(self.session))
        return max(0, self.need - self.seen)


class MemoryGate:
    """Start a build only when the memory it is expected to need is available."""

    def __init__(self):
        self.lock = threading.Lock()
        self.peaks = dict(BUILD_PEAK)
        self.seen = {}
        self.builds = []

    def need(self, unit):
        return self.peaks.get(unit, DEFAULT_BUILD_PEAK)

    def learn(self, unit, peak):
        with self.lock:
            self.seen[unit] = max(self.seen.get(unit, 0), peak)
            self.peaks[unit] = max(self.need(unit), peak)

    def enter(self, unit, state, name):
        need = self.need(unit)
        waited = time.monotonic()
        told = False
        while True:
            with self.lock:
                free = available_memory() - sum(b.outstanding() for b in self.builds)
                alone = not self.builds
                if free >= need or (alone and time.monotonic() - waited > MEMORY_WAIT_LIMIT):
                    build = Build(need, state)
                    self.builds.append(build)
                    break
            if not told:
                print(
                    f"mutants: {name} waits for {need / GIB:.1f} GB of memory, "
                    f"{max(free, 0) / GIB:.1f} GB free", flush=True,
                )
                told = True
            time.sleep(5)
        if told:
            print(
                f"mutants: {name} starts after {format_time(time.monotonic() - waited)} "
                f"with {free / GIB:.1f} GB free", flush=True,
            )
        return build

    def leave(self, build):
        with self.lock:
            self.builds.remove(build)


def format_time(seconds):
    return f"{int(seconds) // 60}m{int(seconds) % 60:02d}s"


def command_run(args):
    build = Path(args.build).resolve()
    rows = read_table(Path(args.table))
    waivers = read_waivers(Path(args.waivers))
    known_survivors = read_known_survivors(KNOWN_SURVIVORS)
    proofs = read_equivalent(Path(args.equivalent))
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [r for r in rows if r["id"] in wanted]
    if args.units:
        wanted = set(args.units.split(","))
        rows = [r for r in rows if r["unit"] in wanted]
    if args.whole:
        for row in rows:
            row["run"] = WHOLE_TARGET
    if not rows:
        print("mutants: no rows selected")
        print("mutants: 0 passed, 1 failed")
        return 1

    # Snapshot the work tree once
    build.mkdir(parents=True, exist_ok=True)
    wrapper = write_wrapper(build / "bin")
    write_object_cache(build / "bin", build / "objects")
    files = tree_files()
    snapshot = build / "tree"
    print(f"mutants: copying {len(files)} files to {snapshot}")
    copy_tree(files, ROOT, snapshot)

    lock = threading.Lock()
    results = {}
    slots = JobSlots()
    memory = MemoryGate()

    # Run each unit's target unmutated first
    baseline_time = {}
    targets = sorted({(r["unit"], r["target"]) for r in rows})
    if not args.no_baseline:

        def baseline(item):
            unit, target = item
            folder = build / f"base-{unit}"
            copy_tree(files, snapshot, folder / "src")
            token = slots.take()
            print(f"mutants: baseline {unit}: make {target}", flush=True)
            try:
                outcome, reason, elapsed, _ = run_target(
                    folder / "src", target, folder / "run.log", wrapper,
                    args.timeout or 3600, args.build_jobs, memory, unit,
                )
            finally:
                slots.give(token)
            verdict = "passed" if outcome == "survived" else " ".join(filter(None, (outcome, reason)))
            print(f"mutants: baseline {unit}: {verdict} in {format_time(elapsed)}", flush=True)
            return unit, outcome, elapsed

        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            for unit, outcome, elapsed in pool.map(baseline, targets):
                baseline_time[unit] = elapsed
                if outcome != "survived":
                    print(f"mutants: baseline {unit} did not pass, see {build}/base-{unit}/run.log")
                    for row in rows:
                        if row["unit"] == unit:
                            results[row["id"]] = ("baseline-failed", 0.0, row["line"])

    # Take the test binaries of passed unit builds from the given build folder, or from the
    # baselines
    def unit_build(unit):
        if args.unit_builds:
            return Path(args.unit_builds).resolve()
        return build / f"base-{unit}" / "src" / "build"

    def binaries(row):
        found = []
        for folder in TARGET_BUILDS.get(row["target"], []):
            origin = unit_build(row["unit"]) / folder
            if origin.is_dir():
                found += [f for f in origin.rglob("*") if is_binary_file(f)]
        return found

    # Start rows with a proof first, then the rows with the largest test binaries, so no
    # long run is left for the end
    pending = [r for r in rows if r["id"] not in results]
    cost = {r["id"]: sum(f.stat().st_size for f in binaries(r)) for r in pending}
    pending.sort(key=lambda r: (r["id"] not in proofs, -cost[r["id"]]))
    done = [len(results)]
    usage = {}
    reasons = {}
    missed = []

    def start_proof(row, source, folder):
        cancel = threading.Event()
        result = {}

        def run():
            # The slot taken here is the one eqy's make uses without a token
            token = slots.take(cancel)
            if token is None:
                result["verdict"] = (False, "eqy not started", 0.0)
                return
            jobs = "the free job slots" if slots.makeflags else f"{args.proof_jobs} jobs"
            print(f"mutants: {row['id']} running {proofs[row['id']]} on {jobs}", flush=True)
            try:
                result["verdict"] = prove(
                    proofs[row["id"]], snapshot, source, folder / "eqy",
                    args.timeout or PROVE_TIMEOUT, args.proof_jobs, cancel, slots.makeflags,
                )
            finally:
                slots.give(token)

        thread = threading.Thread(target=run)
        thread.start()
        return thread, cancel, result

    def mutant(row, alone=False):
        # Alone, the row runs with nothing else of this script beside it, and its proof
        # starts only once its test has passed
        folder = build / row["id"]
        source = folder / "src"
        copy_tree(files, snapshot, source)
        number = apply_row(source / row["file"], row)
        cpu = {"test": 0.0, "eqy": 0.0}
        reason = ""
        if number is None:
            outcome, elapsed = "line-gone", 0.0
        else:
            # Reuse the unit's test binaries with their times, so that make rebuilds only
            # those that hold the mutated file. Objects are left behind, because one
            # changed line alters nearly every generated file of a rebuilt binary.
            for origin in binaries(row):
                target = source / "build" / origin.relative_to(unit_build(row["unit"]))
                target.parent.mkdir(parents=True, exist_ok=True)
                shutil.copy2(origin, target)

            # Start the proof of a listed row beside its test, and stop it if the test kills
            proof = None
            started = time.monotonic()
            if row["id"] in proofs and not alone:
                proof = start_proof(row, source, folder)
            calls = folder / "verilator.calls"
            calls.unlink(missing_ok=True)
            timeout = args.timeout or max(600, 4 * baseline_time.get(row["unit"], NO_BASELINE_TIME))
            # Run the row's own test and seed first, and the whole target only if it passes
            token = slots.take()
            try:
                outcome, reason, elapsed, cpu["test"] = run_target(
                    source, row["target"], folder / "run.log", wrapper, timeout,
                    args.build_jobs, memory, row["unit"], calls, row["run"],
                )
                if outcome == "survived" and row["run"] != WHOLE_TARGET:
                    print(
                        f"mutants: {row['id']} survived {row['run']}, running all of "
                        f"{row['target']}", flush=True,
                    )
                    outcome, reason, more, more_cpu = run_target(
                        source, row["target"], folder / "run_all.log", wrapper, timeout,
                        args.build_jobs, memory, row["unit"], calls,
                    )
                    elapsed += more
                    cpu["test"] += more_cpu
                    missed.append(row["id"])
            finally:
                slots.give(token)

            # A mutant that no binary was rebuilt for was never tested
            if outcome in ("killed", "survived") and not calls.exists():
                outcome = "not-rebuilt"
            if alone and outcome == "survived" and row["id"] in proofs:
                proof = start_proof(row, source, folder)

            # Wait for the proof of a survivor
            if proof is not None:
                thread, cancel, result = proof
                if outcome != "survived":
                    cancel.set()
                thread.join()
                cpu["eqy"] = result.get("verdict", (False, "", 0.0))[2]
                if outcome == "survived":
                    proved, message, _ = result.get("verdict", (False, "eqy did not finish", 0.0))
                    print(f"mutants: {row['id']} {message}", flush=True)
                    if proved:
                        outcome = "equivalent"
                    elapsed = time.monotonic() - started
        if not args.keep:
            shutil.rmtree(source, ignore_errors=True)
        with lock:
            counted = outcome not in RETRIED or alone
            done[0] += counted
            moved = "" if number in (None, row["line"]) else f" (now line {number})"
            print(
                f"mutants: {f'[{done[0]}/{len(rows)}] ' if counted else ''}{row['id']} {row['unit']} "
                f"{row['file']}:{row['line']}{moved} {outcome} in {format_time(elapsed)}, "
                f"processor {cpu['test']:.0f} s" + (f" and eqy {cpu['eqy']:.0f} s" if cpu["eqy"] else "")
                + (f" ({reason})" if reason else ""),
                flush=True,
            )
            previous = usage.get(row["id"], {"test": 0.0, "eqy": 0.0})
            usage[row["id"]] = {key: previous[key] + cpu[key] for key in cpu}
        return row["id"], (outcome, elapsed, number or row["line"]), reason

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for key, value, reason in pool.map(mutant, pending):
            results[key] = value
            reasons[key] = reason

    # Run each row that the system or the clock stopped once more with nothing beside it. A
    # row that still cannot finish is an error, never a kill or a no-build.
    for row in pending:
        if results[row["id"]][0] not in RETRIED:
            continue
        print(
            f"mutants: {row['id']} was stopped ({reasons[row['id']]}), running it again alone",
            flush=True,
        )
        key, value, reason = mutant(row, alone=True)
        if value[0] in RETRIED:
            value = ("error", value[1], value[2])
            reason = f"stopped twice, last {reason}"
        results[key] = value
        reasons[key] = reason
    if not args.keep:
        for unit in {r["unit"] for r in rows}:
            shutil.rmtree(build / f"base-{unit}" / "src", ignore_errors=True)

    # Write results and the summary
    with (build / "results.tsv").open("w") as handle:
        handle.write(
            "id\tunit\tkind\tfile\tline\ttarget\tresult\tseconds\ttest_cpu\teqy_cpu\n"
        )
        for row in rows:
            outcome, elapsed, number = results[row["id"]]
            if outcome == "survived" and row["id"] in waivers:
                outcome = "waived"
            elif outcome == "survived" and row["id"] in known_survivors:
                outcome = "known-survivor"
            results[row["id"]] = (outcome, elapsed, number)
            handle.write(
                f"{row['id']}\t{row['unit']}\t{row['kind']}\t{row['file']}\t{number}\t"
                f"{row['target']}\t{outcome}\t{elapsed:.0f}\t"
                f"{usage.get(row['id'], {}).get('test', 0.0):.0f}\t"
                f"{usage.get(row['id'], {}).get('eqy', 0.0):.0f}\n"
            )

    print()
    print(f"{'id':6} {'unit':8} {'kind':8} {'result':16} {'time':>7}  line")
    for row in rows:
        outcome, elapsed, number = results[row["id"]]
        print(
            f"{row['id']:6} {row['unit']:8} {row['kind']:8} {outcome:16} "
            f"{format_time(elapsed):>7}  {row['file']}:{number}"
        )
    print()

    counts = {}
    for outcome, _, _ in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    for outcome in ("no-build", "line-gone"):
        names = [r["id"] for r in rows if results[r["id"]][0] == outcome]
        if names:
            print(f"mutants: {outcome}, remove from the table: {' '.join(names)}")
    for name in waivers:
        if name in results and results[name][0] != "waived":
            print(f"mutants: waiver {name} is not needed, the mutant is {results[name][0]}")
    for name, reason in known_survivors.items():
        if name in results and results[name][0] == "known-survivor":
            print(f"mutants: known survivor {name}, not counted as passed: {reason}")
        elif name in results:
            print(f"mutants: known survivor {name} is now {results[name][0]}, remove its line")
    for name in proofs:
        if name in results and results[name][0] == "killed":
            print(f"mutants: equivalence row {name} is not needed, the mutant is killed")
    if missed:
        print(f"mutants: run all of the target after their own run passed: {' '.join(sorted(set(missed)))}")
    for outcome in ("survived", "baseline-failed", "not-rebuilt"):
        names = [r["id"] for r in rows if results[r["id"]][0] == outcome]
        if names:
            print(f"mutants: {outcome}: {' '.join(names)}")
    for row in rows:
        if results[row["id"]][0] == "error":
            print(f"mutants: error: {row['id']} {reasons[row['id']]}")

    passed = counts.get("killed", 0) + counts.get("equivalent", 0)
    failed = sum(
        counts.get(o, 0) for o in ("survived", "error", "baseline-failed", "not-rebuilt")
    )
    print(
        f"mutants: {counts.get('killed', 0)} killed, "
        f"{counts.get('equivalent', 0)} equivalent, {counts.get('survived', 0)} survived, "
        f"{counts.get('waived', 0)} waived, {counts.get('known-survivor', 0)} known survivors, "
        f"{counts.get('error', 0)} errors, "
        f"{counts.get('no-build', 0)} no-build, {counts.get('line-gone', 0)} line gone, "
        f"{counts.get('not-rebuilt', 0)} not rebuilt"
    )
    if memory.seen:
        peaks = ", ".join(f"{u} {b / GIB:.1f} GB" for u, b in sorted(memory.seen.items()))
        print(f"mutants: peak memory of a build and run: {peaks}")
    test_cpu = sum(u["test"] for u in usage.values())
    eqy_cpu = sum(u["eqy"] for u in usage.values())
    print(
        f"mutants: processor time {test_cpu:.0f} s in builds and runs, {eqy_cpu:.0f} s in eqy"
    )
    print(f"results in {build / 'results.tsv'}")
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


def command_prove(args):
    # Prove listed rows against a mutated copy of the work tree's RTL
    build = Path(args.build).resolve()
    rows = {r["id"]: r for r in read_table(Path(args.table))}
    proofs = read_equivalent(Path(args.equivalent))
    wanted = args.ids.split(",") if args.ids else list(proofs)
    failed = 0
    for name in wanted:
        if name not in rows or name not in proofs:
            print(f"mutants: {name} has no row or no equivalence entry")
            failed += 1
            continue
        row = rows[name]
        gate = build / name / "gate"
        copy_tree([f for f in tree_files() if f.startswith("rtl/")], ROOT, gate)
        if apply_row(gate / row["file"], row) is None:
            print(f"mutants: {name} line gone in {row['file']}")
            failed += 1
            continue
        print(f"mutants: {name} running {proofs[name]}", flush=True)
        started = time.monotonic()
        proved, message, _ = prove(
            proofs[name], ROOT, gate, build / name / "eqy", args.timeout, args.jobs
        )
        print(f"mutants: {name} {message} in {format_time(time.monotonic() - started)}")
        failed += 0 if proved else 1
    print(f"mutants: {len(wanted) - failed} proved, {failed} failed")
    return 1 if failed else 0


# Main

def main():
    parser = argparse.ArgumentParser(description="RTL mutant draw and run")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--waivers", default=str(WAIVERS))
    parser.add_argument("--equivalent", default=str(EQUIVALENT))
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    commands = parser.add_subparsers(dest="command", required=True)

    draw = commands.add_parser("draw", help="draw lines and append rows")
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--seed", required=True)
    draw.add_argument("--units")

    run = commands.add_parser("run", help="apply and test each row")
    run.add_argument("--ids")
    run.add_argument("--units")
    run.add_argument(
        "--whole", action="store_true", help="run every row against its whole target"
    )
    run.add_argument("--jobs", type=int, default=2)
    run.add_argument("--build-jobs", type=int, default=2)
    run.add_argument(
        "--timeout", type=int, help="seconds; default four baseline runs, and 3600 for a proof"
    )
    run.add_argument(
        "--proof-jobs", type=int, default=2, help="eqy jobs when there is no job server"
    )
    run.add_argument("--keep", action="store_true", help="keep each mutant's copy")
    run.add_argument("--no-baseline", action="store_true")
    run.add_argument(
        "--unit-builds", help="build folder of passed unit tests whose binaries are reused"
    )

    proof = commands.add_parser("prove", help="run the eqy proofs of listed rows")
    proof.add_argument("--ids")
    proof.add_argument("--jobs", type=int, default=2)
    proof.add_argument("--timeout", type=int, default=PROVE_TIMEOUT)

    args = parser.parse_args()
    os.chdir(ROOT)
    if args.command == "draw":
        return command_draw(args)
    if args.command == "prove":
        return command_prove(args)
    return command_run(args)


if __name__ == "__main__":
    sys.exit(main())
