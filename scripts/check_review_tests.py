#!/usr/bin/env python3
# Review table test check

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DOC = ROOT / "doc" / "design_review.rst"

# Unit testbench folder of each unit test target
UNIT_DIRS = {
    "test-corr": "corrector",
    "test-ecc": "ecc",
    "test-errmgr": "errmgr",
    "test-host": "host",
    "test-prim": "prim",
    "test-regs": "regs",
    "test-retpath": "retpath",
    "test-rs": "rs",
    "test-sched": "sched",
    "test-subch": "sched",
    "test-scrub": "scrub",
    "test-sparing": "sparing",
    "test-tracker": "tracker",
}

TOKEN = re.compile(r":doc:`[^`]*`|``([^`]+)``|\"([^\"]+)\"")


def read(path):
    return path.read_text(encoding="utf-8", errors="replace")


def table_rows(text):
    """Return the cells of every body row of the list table"""
    rows = []
    cells = None
    for line in text.splitlines():
        start = re.match(r"^   \* - (.*)$", line)
        more = re.match(r"^     - (.*)$", line)
        if start:
            cells = [start.group(1)]
            rows.append(cells)
        elif more and cells is not None:
            cells.append(more.group(1))
        elif cells is not None and line.startswith("       ") and line.strip():
            cells[-1] += " " + line.strip()
    return [row for row in rows if row[0] != "Id"]


def make_targets():
    targets = set()
    sources = [ROOT / "Makefile"] + sorted((ROOT / "dv" / "mk").glob("*.mk"))
    for path in sources:
        for match in re.finditer(r"^([A-Za-z0-9_.%-]+(?: [A-Za-z0-9_.%-]+)*):(?!=)", read(path), re.M):
            targets.update(match.group(1).split())
    return targets


def formal_proofs():
    match = re.search(r"^FORMAL_PROOFS := (.*)$", read(ROOT / "dv" / "mk" / "formal.mk"), re.M)
    return set(match.group(1).split()) if match else set()


def top_tests():
    listed = set()
    for line in read(ROOT / "dv" / "tests" / "top_tests.txt").splitlines():
        if line.strip() and not line.startswith("#"):
            listed.add(line.split()[0])
    dispatch = set(re.findall(r'^\s+"([a-z0-9_]+)": test_', read(ROOT / "dv" / "tb" / "hf_tb_top.sv"), re.M))
    return listed, dispatch


def unit_sources(target):
    folder = ROOT / "dv" / "unit" / UNIT_DIRS[target]
    text = "".join(read(path) for path in sorted(folder.iterdir()) if path.is_file())
    mk = ROOT / "dv" / "mk" / (target[len("test-"):] + ".mk")
    if target == "test-subch":
        mk = ROOT / "dv" / "mk" / "sched.mk"
    if target == "test-corr":
        mk = ROOT / "dv" / "mk" / "corr.mk"
    return text, read(mk) if mk.exists() else ""


def assertion_names():
    names = set()
    for folder in ("rtl", "dv"):
        for path in (ROOT / folder).rglob("*.sv"):
            names.update(re.findall(r"\b(a_[a-z0-9_]+)\s*:", read(path)))
    return names


def register_text():
    parts = [read(ROOT / "sw" / "include" / "hf_pmc_regs.h"), read(ROOT / "rtl" / "pkg" / "hf_pkg.sv")]
    return "\n".join(parts)


def mutant_ids():
    ids = set()
    for line in read(ROOT / "dv" / "mutants" / "mutants.tsv").splitlines()[1:]:
        if line.strip():
            ids.add(line.split("\t")[0])
    return ids


def main():
    rows = table_rows(read(DOC))
    targets = make_targets()
    proofs = formal_proofs()
    listed, dispatch = top_tests()
    asserts = assertion_names()
    registers = register_text()
    mutants = mutant_ids()
    murphi = {path.name for path in (ROOT / "dv" / "murphi").glob("*.m")}
    errors = []
    named = 0

    # Check the ids of each series run from 1 without a gap or repeat
    ids = [row[0].strip() for row in rows]
    print(f"review: {len(rows)} rows")
    series = {}
    for ident in ids:
        match = re.match(r"^([A-Z0-9]+)-(\d+)$", ident)
        if not match:
            errors.append(f"row id {ident!r} is not SERIES-NUMBER")
            continue
        series.setdefault(match.group(1), []).append(int(match.group(2)))
    for name, numbers in series.items():
        if numbers != list(range(1, len(numbers) + 1)):
            errors.append(f"ids of {name} are {numbers}, not 1 to {len(numbers)} in order")
    for row in rows:
        if len(row) != 5 or not all(cell.strip() for cell in row):
            errors.append(f"{row[0]}: row has {len(row)} cells or an empty one")

    # Check every name in the test column against the target before it
    for row in rows:
        ident = row[0].strip()
        if len(row) < 5:
            continue
        target = None
        found = 0
        for match in TOKEN.finditer(row[4]):
            literal, quoted = match.group(1), match.group(2)
            if literal is None and quoted is None:
                continue
            if literal and (literal.startswith("test-") or literal.startswith("make ")):
                target = literal[len("make "):] if literal.startswith("make ") else literal
                base = target.split()[0]
                if base.startswith("formal-"):
                    ok = base[len("formal-"):] in proofs and (ROOT / "dv" / "formal" / base[len("formal-"):]).is_dir()
                else:
                    ok = base in targets
                if not ok:
                    errors.append(f"{ident}: make target {base} does not exist")
                found += 1
                continue
            name = literal if literal is not None else quoted
            if literal and re.match(r"^a_[a-z0-9_]+$", literal):
                ok = literal in asserts
                kind = "assertion"
            elif literal and re.match(r"^M\d{3}$", literal):
                ok = literal in mutants
                kind = "mutant"
            elif literal and re.match(r"^[A-Z][A-Z0-9_]*(\[[0-9:]+\])?$", literal):
                ok = re.sub(r"\[.*\]$", "", literal) in registers
                kind = "register or event"
            elif target is None:
                errors.append(f"{ident}: {name!r} names no make target before it")
                continue
            elif target == "test-top":
                ok = literal is not None and name in listed and name in dispatch
                kind = "top-level test"
            elif target == "model":
                ok = name in murphi
                kind = "Murphi model"
            elif target in UNIT_DIRS:
                tb, mk = unit_sources(target)
                if quoted is not None:
                    ok = f'"{name}"' in tb
                else:
                    ok = bool(re.search(rf"\b{re.escape(name)}\b", mk)) or bool(
                        re.search(rf"task automatic (test_)?{re.escape(name)}\b", tb))
                kind = f"{target} case"
            else:
                errors.append(f"{ident}: {name!r} follows {target}, which takes no names")
                continue
            if ok:
                named += 1
            else:
                errors.append(f"{ident}: {kind} {name!r} does not exist")
        if found == 0:
            errors.append(f"{ident}: no make target in the test column")

        # Catch a test name left in plain text, where it would not be checked
        plain = TOKEN.sub(" ", row[4])
        for word in re.findall(r"\b[a-z][a-z0-9]*_[a-z0-9_]+\b|\btest-[a-z]+\b", plain):
            errors.append(f"{ident}: {word!r} is not marked as a name")

    print(f"review: {named} named tests, cases and checks found")
    for error in errors:
        print(f"review: FAIL {error}")
    print(f"review: {len(errors)} problems")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
