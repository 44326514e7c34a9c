#!/usr/bin/env python3
# Coverage report per unit

import argparse
import collections
import re
import sys

UNITS = [
    ("in", "ftd_in"),
    ("sync", "ftd_sync"),
    ("ring", "ftd_ring"),
    ("ctl", "ftd_ctl"),
    ("bm", "ftd_bm"),
    ("siso", "ftd_siso"),
    ("llr", "ftd_llr"),
    ("pi", "ftd_pi"),
    ("out", "ftd_out"),
    ("csr", "ftd_csr"),
    ("engine", "ftd_engine"),
    ("common", "common"),
    ("top", "top"),
]
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: ERROR: {message}")
    print("coverage: FAIL")
    sys.exit(1)


# Read the merged points, summing the instances of each source point
def read_points(path):
    points = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            kind = fields.get("t", "")
            name = fields.get("o", "")
            if kind == "user":
                # Name a point by its checker instance, whatever the build's hierarchy above it
                name = re.sub(r"^.*\.(?=u_\w+_sva\.)", "", fields.get("h", "")) or name
                # Verilator joins a generate block to its cover point with __DOT__
                name = name.replace("__DOT__", ".")
            key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), kind, name)
            points[key] += int(match.group(2))
    return points


# Read the exclusions, each with its reason
def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 4 or not columns[3].strip():
                fail(f"{path}:{number}: needs file, line, kind and a reason")
            file, place, kind, reason = columns
            if kind not in ("line", "branch", "all"):
                fail(f"{path}:{number}: kind must be line, branch or all")
            exclusions.append([file, place, kind, reason, 0, lines_of(file, place, f"{path}:{number}")])
    return exclusions


# Lines of a place: N, N-M or function:NAME
def lines_of(file, place, where):
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", place)
    if match:
        return range(int(match.group(1)), int(match.group(2) or match.group(1)) + 1)
    match = re.fullmatch(r"function:(\w+)", place)
    if not match:
        fail(f"{where}: place must be N, N-M or function:NAME")
    try:
        with open(file, encoding="utf-8") as source:
            text = source.read().split("\n")
    except OSError:
        fail(f"{where}: cannot read {file}")
    start = None
    for number, line in enumerate(text, 1):
        if start is None and re.search(rf"\bfunction\b.*\b{match.group(1)}\s*[;(]", line):
            start = number
        elif start is not None and re.search(r"\bendfunction\b", line):
            return range(start, number + 1)
    fail(f"{where}: no function {match.group(1)} in {file}")


def excluded(exclusions, file, line, kind):
    for exclusion in exclusions:
        if exclusion[0] == file and exclusion[2] in (kind, "all") and line in exclusion[5]:
            exclusion[4] += 1
            return True
    return False


def unit_of(file):
    parts = file.split("/")
    if len(parts) < 3 or parts[0] != "rtl" or parts[1] == "sva":
        return None
    if parts[1] == "include":
        return "common"
    for folder, unit in UNITS:
        if parts[1] == folder:
            return unit
    fail(f"{file} belongs to no unit")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--missed", help="file for the list of missed points")
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions)

    # Count lines and branches per unit
    totals = {unit: {"line": [0, 0], "branch": [0, 0]} for _, unit in UNITS}
    missed = []
    user = collections.Counter()
    for (file, line, _, kind, name), count in sorted(points.items()):
        if kind == "user":
            user[name] += count
            continue
        unit = unit_of(file)
        if unit is None or kind not in ("line", "branch"):
            continue
        if excluded(exclusions, file, line, kind):
            continue
        totals[unit][kind][1] += 1
        if count:
            totals[unit][kind][0] += 1
        else:
            missed.append(f"{file}:{line} {kind} {name}")

    # Print the table
    print(f"{'unit':<12}{'lines':>18}{'branches':>20}")
    grand = {"line": [0, 0], "branch": [0, 0]}
    for _, unit in UNITS:
        row = f"{unit:<12}"
        for kind in ("line", "branch"):
            hit, total = totals[unit][kind]
            grand[kind][0] += hit
            grand[kind][1] += total
            row += f"{hit:>8}/{total:<6}{percent(hit, total):5.1f}%"
        print(row)
    row = f"{'total':<12}"
    for kind in ("line", "branch"):
        row += f"{grand[kind][0]:>8}/{grand[kind][1]:<6}{percent(*grand[kind]):5.1f}%"
    print(row)
    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as out:
            out.write("\n".join(missed) + "\n")

    status = 0
    if grand["line"][1] == 0 or grand["branch"][1] == 0:
        fail("no RTL line or branch points in the data")
    for kind in ("line", "branch"):
        if percent(*grand[kind]) < args.min:
            print(f"coverage: {kind} coverage is under {args.min:g}%")
            status = 1
    for exclusion in exclusions:
        if exclusion[4] == 0:
            print(f"coverage: exclusion {exclusion[0]}:{exclusion[1]} {exclusion[2]} matches no point")
            status = 1

    # Check the test plan's cover points
    print()
    print("cover points")
    with open(args.points, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 2:
                fail(f"{args.points}:{number}: needs a point name and the plan's name")
            name, plan = columns
            if name not in user:
                print(f"  MISSING  {name} ({plan})")
                status = 1
            elif user[name] == 0:
                print(f"  NOT HIT  {name} ({plan})")
                status = 1
            else:
                print(f"  {user[name]:>8} {name} ({plan})")

    print("coverage: " + ("PASS" if status == 0 else "FAIL"))
    return status


if __name__ == "__main__":
    sys.exit(main())
