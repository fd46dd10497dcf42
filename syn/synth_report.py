#!/usr/bin/env python3
"""Unit synthesis report."""

import json
import sys
from pathlib import Path

MACRO_PREFIXES = ("fakeram7_", "fakeregfile_")


def read_stat(unit_dir):
    design = json.loads((unit_dir / "stat.json").read_text())["design"]
    by_type = design.get("num_cells_by_type", {})
    macros = sum(count for name, count in by_type.items() if name.startswith(MACRO_PREFIXES))
    return design["num_cells"], macros, design["area"]


def read_sta(path):
    fields = {}
    if path.exists():
        for line in path.read_text().splitlines():
            key, _, value = line.partition(" ")
            fields[key] = value
    return fields


def unit_row(build, unit):
    unit_dir = build / unit
    status_file = unit_dir / "status"
    status = status_file.read_text().strip() if status_file.exists() else "FAILED not run"
    row = {"unit": unit, "status": status}
    if status == "ok" and not (unit_dir / "stat.json").exists():
        row["status"] = "FAILED no results"
    if row["status"] == "ok":
        row["cells"], row["macros"], row["area"] = read_stat(unit_dir)
        row["raw"] = read_sta(unit_dir / "sta.txt")
        row["buffered"] = read_sta(unit_dir / "sta_buffered.txt")
        if "slack" not in row["buffered"]:
            row["status"] = "FAILED buffered timing"
    return row


def main():
    build = Path(sys.argv[1])
    units = sys.argv[2].split()
    tops = sys.argv[3].split()
    full_counts = dict(item.split("=") for item in sys.argv[4].split())

    # Gather every unit and top, a missing result counts as failed
    rows = [unit_row(build, unit) for unit in units + tops]
    by_unit = {row["unit"]: row for row in rows}
    lines = []
    header = (
        f"{'unit':<16} {'cells':>9} {'macros':>6} {'area um2':>10} {'raw slack':>10} "
        f"{'slack ps':>9}  worst path after buffering"
    )
    lines.append(header)
    lines.append("-" * len(header))
    for row in rows:
        if "cells" not in row:
            lines.append(f"{row['unit']:<16} {row['status']}")
            continue
        raw = row["raw"].get("slack", "-")
        buffered = row["buffered"]
        path = f"{buffered.get('start', '-')} -> {buffered.get('end', '-')}"
        lines.append(
            f"{row['unit']:<16} {row['cells']:>9} {row['macros']:>6} {row['area']:>10.1f} "
            f"{raw:>10} {buffered.get('slack', 'FAILED'):>9}  {path}"
        )

    # Estimate the full-size top from its slices
    lines.append("")
    missing = [unit for unit in full_counts if "cells" not in by_unit.get(unit, {})]
    if missing:
        lines.append(f"full-size top (sum of slices): FAILED, missing {' '.join(missing)}")
    else:
        cells = sum(int(count) * by_unit[unit]["cells"] for unit, count in full_counts.items())
        macros = sum(int(count) * by_unit[unit]["macros"] for unit, count in full_counts.items())
        area = sum(int(count) * by_unit[unit]["area"] for unit, count in full_counts.items())
        parts = " + ".join(f"{count} x {unit}" for unit, count in full_counts.items())
        lines.append(f"full-size top (sum of slices): {cells} cells, {macros} macros, {area:.1f} um2 ({parts})")

    # List memories that the layout flow refuses
    lines.append("")
    lines.append("inferred memories over 4096 bits:")
    found = False
    unchecked = []
    for row in rows:
        memories = build / row["unit"] / "memories.txt"
        if "cells" not in row:
            continue
        if not memories.exists():
            unchecked.append(row["unit"])
            continue
        for memory in memories.read_text().splitlines():
            lines.append(f"  {row['unit']}: {memory}")
            found = True
    if not found:
        lines.append("  none found")
    if unchecked:
        lines.append(f"  not checked: {' '.join(unchecked)}")

    failed = [row["unit"] for row in rows if row["status"] != "ok"]
    lines.append(f"failed: {' '.join(failed) if failed else 'none'}")
    text = "\n".join(lines) + "\n"
    (build / "report.txt").write_text(text)
    print(text, end="")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
