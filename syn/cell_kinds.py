#!/usr/bin/env python3
"""Sum the generic cells of one unit by kind."""

import re
import sys

KINDS = [
    ("flops", ("$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$aldff")),
    ("multiplexers", ("$mux", "$pmux", "$bmux", "$shiftx", "$demux", "$shift")),
    ("comparators", ("$eq", "$ne", "$lt", "$le", "$gt", "$ge")),
    ("XOR networks", ("$xor", "$xnor", "$reduce_xor", "$reduce_xnor")),
    ("adders", ("$add", "$sub", "$alu", "$neg")),
    ("AND/OR logic", ("$and", "$or", "$not", "$reduce_and", "$reduce_or", "$reduce_bool",
                      "$logic_and", "$logic_or", "$logic_not")),
]


def main():
    unit, path = sys.argv[1], sys.argv[2]
    bits = {}
    found = False
    try:
        lines = open(path).read().splitlines()
    except OSError:
        print(f"cell_kinds: {unit}: FAILED, {path} is missing")
        return 1
    for line in lines:
        # Lines read "count $type_WIDTH" or "count $type_WIDTH_SELECT"
        match = re.match(r"\s+(\d+)\s+(\$[a-z_]+?)_(\d+)(?:_(\d+))?\s*$", line)
        if not match:
            continue
        found = True
        count, cell, width = int(match.group(1)), match.group(2), int(match.group(3))
        select = int(match.group(4) or 0)

        # Weigh a wide multiplexer by its two-input multiplexers
        if cell == "$pmux":
            width *= select
        elif cell == "$bmux":
            width *= (1 << select) - 1
        kind = next((name for name, cells in KINDS if cell in cells), "other")
        bits[kind] = bits.get(kind, 0) + width * count
    if not found:
        print(f"cell_kinds: {unit}: no cell lines in {path}")
        return 1
    total = sum(bits.values())
    parts = ", ".join(f"{kind} {bits[kind]}" for kind in sorted(bits, key=bits.get, reverse=True))
    print(f"cell_kinds: {unit}: {total} bit cells ({parts})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
