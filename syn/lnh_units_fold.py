#!/usr/bin/env python3
"""usage: lnh_units_fold.py <reports>/lnh_units_<stage>.txt"""

import re
import sys

INDEX = re.compile(r"\[(\d+)\]")


def ranges(numbers):
    numbers = sorted(set(numbers))
    spans = []
    start = previous = numbers[0]
    for number in numbers[1:] + [None]:
        if number is not None and number == previous + 1:
            previous = number
            continue
        spans.append(str(start) if start == previous else f"{start}-{previous}")
        if number is not None:
            start = previous = number
    return ",".join(spans)


def spread(values):
    low, high = min(values), max(values)
    return f"{low:,}" if low == high else f"{low:,} to {high:,}"


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__.strip())
    with open(sys.argv[1]) as table:
        lines = [line.split() for line in table if line.strip()]
    if not lines or lines[0] != ["unit", "cells", "registers"]:
        sys.exit(f"{sys.argv[1]}: not a unit table")

    rows = []
    total = None
    for fields in lines[1:]:
        if len(fields) != 3 or not fields[1].isdigit() or not fields[2].isdigit():
            sys.exit(f"{sys.argv[1]}: unparsed line: {' '.join(fields)}")
        name, cells, registers = fields[0], int(fields[1]), int(fields[2])
        if name == "total":
            total = (cells, registers)
        else:
            rows.append((name, cells, registers))
    if total is None:
        sys.exit(f"{sys.argv[1]}: no total line")

    # instances that differ only in their index share a row, except port 0,
    # which is the upstream port and is built with its own parameters
    groups = {}
    for name, cells, registers in rows:
        upstream = ".g_port[0]." in name
        indices = [int(index) for index in INDEX.findall(name)]
        key = (INDEX.sub("[*]", name), upstream)
        group = groups.setdefault(key, {"indices": [], "cells": [], "registers": []})
        group["indices"].append(indices)
        group["cells"].append(cells)
        group["registers"].append(registers)

    table = []
    for (pattern, upstream), group in groups.items():
        if "." not in pattern:
            continue
        if upstream:
            label = pattern.replace("[*]", "[0]", 1).replace("[*]", "[{}]")
        else:
            label = pattern.replace("[*]", "[{}]")
        columns = list(zip(*group["indices"]))
        label = label.format(*(ranges(column) for column in columns)) if columns else label
        table.append((label, group))
    for (pattern, _), group in groups.items():
        if "." not in pattern:
            table.append((pattern, group))

    sum_cells = sum(cells for _, cells, _ in rows)
    sum_registers = sum(registers for _, _, registers in rows)
    if (sum_cells, sum_registers) != total:
        sys.exit(f"{sys.argv[1]}: rows add up to {sum_cells} cells and {sum_registers} registers, "
                 f"the total line gives {total[0]} and {total[1]}")

    print(".. list-table::")
    print("   :header-rows: 1")
    print("   :widths: 40 9 15 14 11 11")
    print()
    for heading in ("Instance", "Count", "Cells each", "Registers each", "Cells", "Registers"):
        print(f"   {'*' if heading == 'Instance' else ' '} - {heading}")
    for label, group in table:
        print(f"   * - ``{label}``")
        print(f"     - {len(group['cells'])}")
        print(f"     - {spread(group['cells'])}")
        print(f"     - {spread(group['registers'])}")
        print(f"     - {sum(group['cells']):,}")
        print(f"     - {sum(group['registers']):,}")
    print("   * - total")
    print("     -")
    print("     -")
    print("     -")
    print(f"     - {total[0]:,}")
    print(f"     - {total[1]:,}")


if __name__ == "__main__":
    main()
