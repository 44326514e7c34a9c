#!/usr/bin/env python3
"""Cells per unit and storage arrays of one synthesized build."""

import argparse
import json
import sys

# Modules whose cells count toward the unit that instances them
SHARED_PREFIXES = ("ftd_ram_", "ftd_fifo", "ftd_rst_sync", "ftd_engine", "ftd_top",
                   "ftd_large", "ftd_small")
COUNTED_BITS = 512
FLOP_PREFIXES = ("DFF", "ASYNC_DFF")
MACRO_PREFIXES = ("fakeram", "fakeregfile")


def base_name(module):
    return module.lstrip("\\").split("$")[0]


def unit_of(module, parent_unit):
    name = base_name(module)
    if not name.startswith("ftd_") or name.startswith(SHARED_PREFIXES):
        return parent_unit
    return name.split("_")[1]


def load_stat(path):
    # Skip the liberty messages that precede the JSON text
    text = open(path).read()
    return json.loads(text[text.index("{"):])["modules"]


def walk(modules, module, unit, count, totals):
    info = modules[module]
    unit = unit_of(module, unit)
    entry = totals.setdefault(unit, {"cells": 0, "area": 0.0, "flops": 0, "macros": {}})
    own_area = info["area"]
    for cell_type, number in info["num_cells_by_type"].items():
        child = "\\" + cell_type
        if child in modules:
            own_area -= number * modules[child]["area"]
            walk(modules, child, unit, count * number, totals)
        elif cell_type.startswith(MACRO_PREFIXES):
            entry["macros"][cell_type] = entry["macros"].get(cell_type, 0) + count * number
        elif cell_type.startswith(FLOP_PREFIXES):
            entry["flops"] += count * number
    entry["cells"] += count * info["num_cells"]
    entry["area"] += count * own_area


def report_cells(modules, top):
    totals = {}
    walk(modules, "\\" + top, "top", 1, totals)
    print(f"{'unit':<10} {'cells':>9} {'flops':>8} {'area um2':>11}  macros")
    for unit in sorted(totals):
        entry = totals[unit]
        macros = ", ".join(f"{number} {name}" for name, number in sorted(entry["macros"].items()))
        print(f"{unit:<10} {entry['cells']:>9} {entry['flops']:>8} {entry['area']:>11.1f}  {macros}")
    cells = sum(entry["cells"] for entry in totals.values())
    area = sum(entry["area"] for entry in totals.values())
    flops = sum(entry["flops"] for entry in totals.values())
    print(f"{'total':<10} {cells:>9} {flops:>8} {area:>11.1f}")


def report_memories(path, limit):
    arrays = []
    for line in open(path):
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 3:
            sys.exit(f"report: unparsed memory line: {line!r}")
        name, words, width = fields[0], int(fields[1]), int(fields[2])
        arrays.append((words * width, name, words, width))
    if not arrays:
        sys.exit("report: no storage arrays found")

    counted = sorted((entry for entry in arrays if entry[0] >= COUNTED_BITS), reverse=True)
    small = [entry for entry in arrays if entry[0] < COUNTED_BITS]
    print(f"{'array':<60} {'words':>6} {'width':>6} {'bits':>9}")
    for bits, name, words, width in counted:
        print(f"{name:<60} {words:>6} {width:>6} {bits:>9}")
    total = sum(entry[0] for entry in counted)
    print(f"{len(counted)} arrays of {COUNTED_BITS} bits or more: {total} bits, "
          f"limit {limit} bits, margin {limit - total} bits")
    print(f"{len(small)} smaller arrays: {sum(entry[0] for entry in small)} bits, not counted")
    return total <= limit


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--stat", required=True)
    parser.add_argument("--memories", required=True)
    parser.add_argument("--limit", type=int, required=True)
    args = parser.parse_args()

    print(f"== {args.build}: cells per unit (ASAP7 RVT, slow corner)")
    report_cells(load_stat(args.stat), args.top)
    print(f"== {args.build}: storage arrays")
    within = report_memories(args.memories, args.limit)
    print(f"synth {args.build}: memory {'within' if within else 'OVER'} limit: "
          f"{'PASS' if within else 'FAIL'}")
    return 0 if within else 1


if __name__ == "__main__":
    sys.exit(main())
