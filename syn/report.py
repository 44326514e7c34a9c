#!/usr/bin/env python3
"""Cells per unit and storage bits of one synthesized build."""

import argparse
import json
import re
import sys

# Modules whose cells count toward the unit that instances them
SHARED_PREFIXES = ("ftd_ram_", "ftd_fifo", "ftd_rst_sync", "ftd_engine", "ftd_top",
                   "ftd_large", "ftd_small")
WRAPPER_PREFIX = "ftd_ram_"
COUNTED_BITS = 512
FLOP_PREFIXES = ("DFF", "ASYNC_DFF")
MACRO_PREFIXES = ("fakeram", "fakeregfile")
MACRO_SHAPE = re.compile(r"_(\d+)x(\d+)$")
# Flop arrays that a RAM wrapper keeps beside its macros, split by bit columns
TAIL_ARRAY = re.compile(r"\.g_(depth|width)_tail\.g_part\[\d+\]\.\1_tail$")
# A RAM wrapper that holds the depth tail of an outer one
TAIL_WRAPPER = ".g_depth_tail.u_tail"


def base_name(module):
    return module.lstrip("\\").split("$")[0]


def instance_path(module):
    # Modules are named after the instance they were elaborated for
    name = module.lstrip("\\")
    if "$" not in name:
        return ""
    path = name.split("$", 1)[1]
    return path.split(".", 1)[1] if "." in path else ""


def unit_of(module, parent_unit):
    name = base_name(module)
    if not name.startswith("ftd_") or name.startswith(SHARED_PREFIXES):
        return parent_unit
    return name.split("_")[1]


def macro_bits(cell_type):
    shape = MACRO_SHAPE.search(cell_type)
    if not shape:
        sys.exit(f"report: no depth and width in macro name {cell_type}")
    return int(shape.group(1)) * int(shape.group(2))


def load_stat(path):
    # Skip the liberty messages that precede the JSON text
    text = open(path).read()
    return json.loads(text[text.index("{"):])["modules"]


class Walk:
    """Totals per unit, and macros per outermost RAM wrapper."""

    def __init__(self, modules, top):
        self.modules = modules
        self.units = {}
        self.placed = {}
        self.holders = {}
        self.visit("\\" + top, "top", None, 1)

    def visit(self, module, unit, wrapper, count):
        info = self.modules[module]
        unit = unit_of(module, unit)
        if wrapper is None and base_name(module).startswith(WRAPPER_PREFIX):
            wrapper = instance_path(module)
        self.placed[module] = (unit, wrapper, count)
        entry = self.units.setdefault(unit, {"cells": 0, "area": 0.0, "flops": 0, "macros": {}})
        own_area = info.get("area", 0.0)
        for cell_type, number in info["num_cells_by_type"].items():
            child = "\\" + cell_type
            if child in self.modules:
                own_area -= number * self.modules[child].get("area", 0.0)
                self.visit(child, unit, wrapper, count * number)
            elif cell_type.startswith(MACRO_PREFIXES):
                holder = self.holders.setdefault(wrapper or instance_path(module),
                                                 {"unit": unit, "macros": {}})
                for table in (entry["macros"], holder["macros"]):
                    table[cell_type] = table.get(cell_type, 0) + count * number
            elif cell_type.startswith(FLOP_PREFIXES):
                entry["flops"] += count * number
        entry["cells"] += count * info["num_cells"]
        entry["area"] += count * own_area


def report_cells(walk):
    print(f"{'unit':<10} {'cells':>9} {'flops':>8} {'area um2':>11}  macros")
    for unit in sorted(walk.units):
        entry = walk.units[unit]
        macros = ", ".join(f"{number} {name}" for name, number in sorted(entry["macros"].items()))
        print(f"{unit:<10} {entry['cells']:>9} {entry['flops']:>8} {entry['area']:>11.1f}  "
              f"{macros}")
    cells = sum(entry["cells"] for entry in walk.units.values())
    area = sum(entry["area"] for entry in walk.units.values())
    flops = sum(entry["flops"] for entry in walk.units.values())
    print(f"{'total':<10} {cells:>9} {flops:>8} {area:>11.1f}")


def load_memories(path, walk):
    # Place each array by its module, and name it by its wrapper if it has one
    arrays = {"logical": [], "mapped": []}
    for line in open(path):
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 5 or fields[0] not in arrays:
            sys.exit(f"report: unparsed memory line: {line!r}")
        view, module, memory = fields[0], "\\" + fields[1].lstrip("\\"), fields[2]
        if module not in walk.placed:
            sys.exit(f"report: array {memory} of {module} is not in the netlist hierarchy")
        unit, wrapper, count = walk.placed[module]
        name = wrapper or ".".join(filter(None, [instance_path(module), memory]))
        bits = int(fields[3]) * int(fields[4])
        tail = TAIL_ARRAY.search(memory)
        if tail and not wrapper:
            sys.exit(f"report: tail array {memory} of {module} is outside a RAM wrapper")
        # Every flop array of a tail wrapper is part of the outer array
        kind = tail.group(1) if tail else None
        if kind is None and TAIL_WRAPPER in instance_path(module):
            kind = "depth"
        arrays[view].append({"name": name, "unit": unit, "count": count,
                             "shape": f"{fields[3]}x{fields[4]}", "bits": bits,
                             "words": int(fields[3]), "width": int(fields[4]),
                             "tail": kind, "tail_key": (instance_path(module), kind)})
    if not arrays["logical"]:
        sys.exit("report: no storage arrays found")
    return arrays


def report_memories(walk, arrays, limit):
    # Gather one row per array from the logical read, the flops and the macros
    rows = {}

    def row(name, unit):
        return rows.setdefault(name, {"unit": unit, "shape": "", "logical": 0, "macros": 0,
                                      "macro_bits": 0, "flop_bits": 0, "held": [],
                                      "tails": {}})

    for entry in arrays["logical"]:
        if entry["bits"] >= COUNTED_BITS:
            item = row(entry["name"], entry["unit"])
            item["shape"] = entry["shape"]
            if entry["count"] > 1:
                item["shape"] = f"{entry['count']}x{entry['shape']}"
            item["logical"] += entry["count"] * entry["bits"]
    for entry in arrays["mapped"]:
        if entry["tail"]:
            # Count every tail part whatever its size, and show each tail whole
            item = row(entry["name"], entry["unit"])
            item["flop_bits"] += entry["count"] * entry["bits"]
            tail = item["tails"].setdefault(entry["tail_key"], {"words": entry["words"], "width": 0})
            tail["width"] += entry["width"]
        elif entry["bits"] >= COUNTED_BITS:
            item = row(entry["name"], entry["unit"])
            item["flop_bits"] += entry["count"] * entry["bits"]
            item["held"].append(f"flops {entry['shape']}")
    for name, holder in walk.holders.items():
        item = row(name, holder["unit"])
        for cell_type, number in sorted(holder["macros"].items()):
            item["macros"] += number
            item["macro_bits"] += number * macro_bits(cell_type)
            item["held"].append(f"{number} {cell_type}")
    for item in rows.values():
        held = ", ".join(item["held"])
        tails = [f"{tail['words']}x{tail['width']} flops"
                 for _, tail in sorted(item["tails"].items())]
        item["held"] = " + ".join(filter(None, [held] + tails))

    # Check that every array is held, and in no fewer bits than it stores
    for name, item in rows.items():
        item["counted"] = item["macro_bits"] + item["flop_bits"]
        if item["counted"] == 0 or item["macro_bits"] and item["counted"] < item["logical"]:
            sys.exit(f"report: {name} stores {item['logical']} bits but the netlist holds "
                     f"{item['counted']}")

    print(f"{'array':<58} {'unit':<6} {'words x width':>14} {'logical':>9} {'counted':>9}  "
          "held in")
    for name, item in sorted(rows.items(), key=lambda pair: (-pair[1]["counted"], pair[0])):
        print(f"{name:<58} {item['unit']:<6} {item['shape']:>14} {item['logical']:>9} "
              f"{item['counted']:>9}  {item['held']}")

    # Sum per unit
    fields = ("macros", "macro_bits", "flop_bits", "logical")
    units = {}
    for item in rows.values():
        entry = units.setdefault(item["unit"], dict.fromkeys(fields, 0))
        for field in fields:
            entry[field] += item[field]
    units["total"] = {field: sum(entry[field] for entry in units.values()) for field in fields}
    print(f"\n{'unit':<10} {'macros':>7} {'macro bits':>11} {'flop bits':>10} {'counted':>9} "
          f"{'logical':>9}")
    for unit in sorted(units, key=lambda name: (name == "total", name)):
        entry = units[unit]
        print(f"{unit:<10} {entry['macros']:>7} {entry['macro_bits']:>11} {entry['flop_bits']:>10} "
              f"{entry['macro_bits'] + entry['flop_bits']:>9} {entry['logical']:>9}")

    # Judge both totals against the limit
    total = units["total"]
    counted = total["macro_bits"] + total["flop_bits"]
    small = [entry for entry in arrays["mapped"]
             if entry["bits"] < COUNTED_BITS and not entry["tail"]]
    print(f"\nmacros and flop arrays: {counted} bits ({total['macro_bits']} in "
          f"{total['macros']} macros, {total['flop_bits']} in macro tails and flop arrays of "
          f"{COUNTED_BITS} bits or more), "
          f"limit {limit} bits, margin {limit - counted} bits")
    print(f"logical arrays of {COUNTED_BITS} bits or more: {total['logical']} bits, "
          f"limit {limit} bits, margin {limit - total['logical']} bits")
    small_bits = sum(entry["count"] * entry["bits"] for entry in small)
    print(f"{len(small)} smaller flop arrays: {small_bits} bits, not counted")
    return counted <= limit and total["logical"] <= limit


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--stat", required=True)
    parser.add_argument("--memories", required=True)
    parser.add_argument("--limit", type=int, required=True)
    parser.add_argument("--elaborated", action="store_true",
                        help="the hierarchy is elaborated only, so skip the cell table")
    args = parser.parse_args()

    walk = Walk(load_stat(args.stat), args.top)
    if not args.elaborated:
        print(f"== {args.build}: cells per unit (ASAP7 RVT, slow corner)")
        report_cells(walk)
    source = "elaborated hierarchy" if args.elaborated else "synthesized netlist"
    print(f"== {args.build}: storage arrays, macros from the {source}")
    within = report_memories(walk, load_memories(args.memories, walk), args.limit)
    step = "memory" if args.elaborated else "synth"
    print(f"{step} {args.build}: memory {'within' if within else 'OVER'} limit: "
          f"{'PASS' if within else 'FAIL'}")
    return 0 if within else 1


if __name__ == "__main__":
    sys.exit(main())
