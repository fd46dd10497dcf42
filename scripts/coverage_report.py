#!/usr/bin/env python3
"""Merge the top-level coverage data and check it against the coverage goals."""

import argparse
import fnmatch
import re
import shutil
import subprocess
import sys
from pathlib import Path

GOAL = 90.0
KINDS = ("line", "branch")
SECTION = "Cover points"


class CoverageError(Exception):
    pass


def read_tests(build_dir):
    """Return the (name, seed) pairs that the test runner listed for one build."""
    jobs = build_dir / "tests.txt"
    if not jobs.is_file():
        raise CoverageError(f"{jobs} is missing, so the top-level tests have not run on this "
                            f"build (run make test-top or make test first)")
    tests = []
    for number, text in enumerate(jobs.read_text().splitlines(), 1):
        fields = text.split()
        if len(fields) != 2:
            raise CoverageError(f"{jobs}:{number}: cannot parse '{text}'")
        tests.append((fields[0], fields[1]))
    if not tests:
        raise CoverageError(f"{jobs} lists no tests")
    return tests


def read_known(path):
    known = set()
    for text in Path(path).read_text().splitlines():
        if text.strip() and not text.startswith("#"):
            known.add(text.split()[0])
    return known


def collect(build, build_dir, known):
    """Find the data file of every test, and fail on a passed test without one."""
    files = []
    for name, seed in read_tests(build_dir):
        data = build_dir / f"{name}.{seed}.dat"
        status = build_dir / f"{name}.{seed}.log.rc"
        code = status.read_text().strip() if status.is_file() else "missing"
        if data.is_file():
            files.append(data)
        elif code == "0":
            raise CoverageError(f"{build}: {name} seed {seed} passed but wrote no {data.name}")
        elif name in known:
            print(f"coverage ({build}): {name} seed {seed} exited with {code} and wrote no "
                  f"data (known issue)")
        else:
            raise CoverageError(f"{build}: {name} seed {seed} exited with {code} and wrote "
                                f"no data")
    print(f"coverage ({build}): {len(files)} data files")
    return files


def check_input(path):
    """Reject a data file with a line that the merge would skip."""
    pattern = re.compile(r"^C '[^']*' \d+$")
    with open(path, errors="replace") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise CoverageError(f"{path} is not a coverage data file")
        for number, line in enumerate(data, 2):
            if not pattern.match(line.rstrip("\n")):
                raise CoverageError(f"{path}:{number}: cannot parse the line")


def merge(tool, files, merged):
    for path in files:
        check_input(path)
    merged.parent.mkdir(parents=True, exist_ok=True)
    merged.unlink(missing_ok=True)
    command = [tool, "--write", str(merged)] + [str(f) for f in files]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        raise CoverageError(f"{tool} failed to merge into {merged}:\n{result.stderr}")


def parse(path):
    """Read a coverage data file into a list of (fields, count)."""
    if not path.is_file():
        raise CoverageError(f"{path} is missing")
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path} is not a coverage data file")
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(lines[1:], 2):
        found = pattern.match(text)
        if not found:
            raise CoverageError(f"{path}:{number}: cannot parse the line")
        fields = {}
        for item in found.group(1).split("\x01"):
            if not item:
                continue
            key, sep, value = item.partition("\x02")
            if not sep:
                raise CoverageError(f"{path}:{number}: cannot parse the key '{item}'")
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise CoverageError(f"{path}:{number}: no '{key}' key")
        points.append((fields, int(found.group(2))))
    if not points:
        raise CoverageError(f"{path} holds no coverage points")
    return points


def read_exclusions(path):
    """Every exclusion is a kind, a target and its reason."""
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or fields[0] not in ("file", "line", "branch", "cover"):
            raise CoverageError(f"{path}:{number}: expected 'file|line|branch|cover TARGET "
                                f"REASON'")
        rules.append({"kind": fields[0], "target": fields[1], "reason": fields[2],
                      "where": f"{path}:{number}", "used": 0})
    return rules


def read_misses(path):
    """Every known miss is a cover point pattern and the reason it is not hit yet."""
    misses = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            raise CoverageError(f"{path}:{number}: expected 'PATTERN REASON'")
        misses.append({"target": fields[0], "reason": fields[1], "where": f"{path}:{number}"})
    return misses


def excluded(rules, kind, source, line):
    """Match a line or branch point of rtl/ against the file, line and branch rules."""
    for rule in rules:
        if rule["kind"] == "file" and fnmatch.fnmatch(source, rule["target"]):
            rule["used"] += 1
            return True
        if rule["kind"] == kind:
            target_file, _, target_lines = rule["target"].rpartition(":")
            first, _, last = target_lines.partition("-")
            if (fnmatch.fnmatch(source, target_file) and
                    int(first) <= line <= int(last or first)):
                rule["used"] += 1
                return True
    return False


def source_name(fields):
    """Return the path of a design file from rtl/ on, or None for other files."""
    name = fields["f"].replace("\\", "/")
    index = name.find("rtl/")
    if index < 0 or (index > 0 and name[index - 1] != "/"):
        return None
    return name[index:]


def line_branch(points, rules):
    """Collapse instances onto source points, then count them per file and kind."""
    merged = {}
    for fields, count in points:
        kind = fields["t"]
        if kind not in KINDS:
            continue
        source = source_name(fields)
        if source is None:
            continue
        key = (kind, source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        merged[key] = merged.get(key, 0) + count
    per_file = {}
    missed = []
    for (kind, source, line, _, comment), count in sorted(merged.items()):
        if excluded(rules, kind, source, line):
            continue
        entry = per_file.setdefault(source, {k: [0, 0] for k in KINDS})
        entry[kind][1] += 1
        if count:
            entry[kind][0] += 1
        else:
            missed.append((source, line, kind, comment))
    return per_file, missed


def point_group(fields):
    """Name a cover point by its place in the design. Indices of the design's generate
    blocks are merged, so a queue counts once whichever host or subchannel fills it.
    The cover modules' own each_ loops stay apart."""
    name = fields.get("h", "")
    name = name.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
    marker = name.find(".u_dut.")
    if marker >= 0:
        name = name[marker + len(".u_dut."):]
    return re.sub(r"\b((?!each_)[A-Za-z_][A-Za-z0-9_]*)\[\d+\]", r"\1[*]", name)


def cover_points(points):
    groups = {}
    for fields, count in points:
        if fields["t"] != "user":
            continue
        label = fields.get("o", "")
        group = groups.setdefault(point_group(fields), {"label": label, "count": 0})
        group["count"] += count
    return groups


def is_heading(text, number):
    """A heading is a line of text with an underline of one punctuation character."""
    if number + 1 >= len(text) or not text[number].strip():
        return False
    underline = text[number + 1]
    return len(underline) >= 3 and len(set(underline)) == 1 and underline[0] in "=-~^"


def read_plan(path):
    """Read the cover point labels from the cover point table of the document."""
    text = Path(path).read_text().splitlines()
    labels = []
    inside = False
    for number, line in enumerate(text):
        if is_heading(text, number):
            inside = line.strip() == SECTION
            continue
        if inside:
            found = re.match(r"^``([a-z0-9_]+)``\s", line)
            if found:
                labels.append(found.group(1))
    if not labels:
        raise CoverageError(f"{path}: no cover point table in section '{SECTION}'")
    return labels


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", nargs=2, action="append", metavar=("NAME", "DIR"),
                        required=True, help="a build and its test folder")
    parser.add_argument("--known", required=True, help="known issues of the top level")
    parser.add_argument("--exclusions", required=True, help="exclusion file")
    parser.add_argument("--misses", required=True, help="cover points known to be missed")
    parser.add_argument("--plan", required=True, help="document with the cover point table")
    parser.add_argument("--out", required=True, help="folder for the merged data")
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--list", type=int, default=25, help="uncovered points to print")
    args = parser.parse_args()

    failures = []
    try:
        if shutil.which(args.tool) is None:
            raise CoverageError(f"{args.tool} is not on the path")
        known = read_known(args.known)
        rules = read_exclusions(args.exclusions)
        misses = read_misses(args.misses)
        plan = read_plan(args.plan)

        # Merge and count each build
        groups = {}
        results = []
        for build, folder in args.build:
            files = collect(build, Path(folder), known)
            if not files:
                raise CoverageError(f"{build}: no coverage data")
            merged = Path(args.out) / f"{build}.dat"
            merge(args.tool, files, merged)
            points = parse(merged)
            per_file, missed = line_branch(points, rules)
            if not per_file:
                raise CoverageError(f"{build}: no line or branch points of rtl/")
            results.append((build, per_file, missed))
            for name, group in cover_points(points).items():
                total = groups.setdefault(name, {"label": group["label"], "count": 0})
                total["count"] += group["count"]
    except CoverageError as error:
        print(f"coverage: ERROR {error}")
        return 1

    # Print line and branch coverage per file and build
    for build, per_file, missed in results:
        print(f"\ncoverage ({build}): line and branch points of rtl/, instances merged")
        print(f"  {'file':44s} {'line':>16s} {'branch':>16s}")
        sums = {k: [0, 0] for k in KINDS}
        for source in sorted(per_file):
            cells = []
            for kind in KINDS:
                hit, total = per_file[source][kind]
                sums[kind][0] += hit
                sums[kind][1] += total
                cells.append(f"{hit:5d}/{total:<5d} {100.0 * hit / total:5.1f}%" if total
                             else f"{'-':>16s}")
            print(f"  {source:44s} {cells[0]:>16s} {cells[1]:>16s}")
        for kind in KINDS:
            hit, total = sums[kind]
            percent = 100.0 * hit / total if total else 0.0
            verdict = "PASS" if percent >= GOAL else "FAIL"
            print(f"{verdict}  {build} {kind} coverage {percent:.1f}% ({hit} of {total}), "
                  f"goal {GOAL:.0f}%")
            if percent < GOAL:
                failures.append(f"{build} {kind} coverage {percent:.1f}%")
        if missed:
            print(f"  first {min(args.list, len(missed))} of {len(missed)} uncovered points:")
            for source, line, kind, comment in missed[:args.list]:
                print(f"    {source}:{line} {kind} {comment}")

    # Check the cover points of both builds together
    print("\ncoverage: cover points, both builds")
    labels = {group["label"] for group in groups.values()}
    for label in plan:
        if label not in labels:
            failures.append(f"cover point {label} is listed but not in the data")
            print(f"FAIL  {label}: listed in the plan but not built")
    for label in sorted(labels - set(plan)):
        failures.append(f"cover point {label} is not listed in the plan")
        print(f"FAIL  {label}: built but not listed in the plan")
    hit_count = 0
    known_count = 0
    for name in sorted(groups):
        group = groups[name]
        rule = next((r for r in rules if r["kind"] == "cover" and
                     fnmatch.fnmatchcase(name, r["target"])), None)
        miss = next((m for m in misses if name == m["target"] or
                     fnmatch.fnmatchcase(name, m["target"])), None)
        if group["count"]:
            hit_count += 1
            note = f" (listed as a known miss in {miss['where']})" if miss else ""
            print(f"HIT   {name} {group['count']}{note}")
        elif miss:
            known_count += 1
            print(f"KNOWN {name}: {miss['reason']}")
        elif rule:
            rule["used"] += 1
            print(f"EXCL  {name}: {rule['reason']}")
        else:
            failures.append(f"cover point {name} missed")
            print(f"MISS  {name}")
    print(f"coverage: {hit_count} of {len(groups)} cover points hit, {known_count} known misses")

    # Every exclusion must still match something
    for rule in rules:
        if not rule["used"]:
            failures.append(f"exclusion {rule['where']} matches nothing")
            print(f"FAIL  exclusion {rule['where']} ({rule['target']}) matches nothing")

    if failures:
        print(f"coverage: FAIL, {len(failures)} problems")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
