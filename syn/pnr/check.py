#!/usr/bin/env python3
"""Sign-off table of the unit layouts."""

import math
import argparse
import json
import re
import sys

CORNERS = ("WC", "BC")


def read_signoff(path):
    # Parse the report written by signoff.tcl
    figures = {}
    for line in open(path):
        section, _, rest = line.strip().partition(": ")
        words = rest.split()
        if section == "routing":
            figures["open_nets"] = int(words[words.index("open_nets") + 1])
        elif section == "timing":
            corner = words[words.index("corner") + 1]
            figures[f"{corner}_setup"] = float(words[words.index("setup_ps") + 1])
            figures[f"{corner}_hold"] = float(words[words.index("hold_ps") + 1])
        elif section == "area":
            figures["die_um2"] = float(words[words.index("die_um2") + 1])
            figures["cell_um2"] = float(words[words.index("cell_um2") + 1])
            figures["cells"] = int(words[words.index("cells") + 1])
        elif section == "macros":
            figures["macros"] = int(words[words.index("count") + 1])
            figures["macro_types"] = words[words.index("types") + 1] if "types" in words[:-1] else "-"
        elif line.strip():
            raise ValueError(f"unparsed line {line.strip()!r}")
    return figures


def read_drc(path):
    # Take the violation count of the detailed router from its metrics
    metrics = json.load(open(path))
    return int(metrics["detailedroute__route__drc_errors"])


def check_block(work, block):
    base = f"{work}/{block}"
    reports = f"{base}/reports/asap7/{block}/base"
    logs = f"{base}/logs/asap7/{block}/base"
    errors = []
    figures = {}
    try:
        figures = read_signoff(f"{reports}/signoff.rpt")
    except (OSError, ValueError) as error:
        errors.append(f"signoff report: {error}")
    try:
        figures["drc"] = read_drc(f"{logs}/5_2_route.json")
    except (OSError, ValueError, KeyError) as error:
        errors.append(f"router DRC count: {error}")

    # Fail on any missing figure or violation
    required = ["open_nets", "drc", "die_um2", "cell_um2", "cells", "macros"]
    required += [f"{corner}_{check}" for corner in CORNERS for check in ("setup", "hold")]
    for name in required:
        if name not in figures:
            errors.append(f"{name} missing")
    if figures.get("open_nets", 0) != 0:
        errors.append(f"{figures['open_nets']} nets not routed")
    if figures.get("drc", 0) != 0:
        errors.append(f"{figures['drc']} router DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures.get(f"{corner}_{check}")
            if slack is not None and math.copysign(1.0, slack) < 0:
                errors.append(f"{check} slack {slack} ps at {corner}")
    return figures, errors


def show(value, form):
    width = int(form.split(".")[0].rstrip("df"))
    return format("-", f">{width}") if value is None else format(value, form)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="folder of the block layouts")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    header = (f"{'block':<16} {'cells':>7} {'die um2':>9} {'cell um2':>9} {'macros':>6} {'open':>4} "
              f"{'drc':>4} {'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8}  result")
    print(header)
    failed = []
    for block in args.blocks:
        figures, errors = check_block(args.work, block)
        get = figures.get
        print(f"{block:<16} {show(get('cells'), '7d')} {show(get('die_um2'), '9.0f')} "
              f"{show(get('cell_um2'), '9.0f')} {show(get('macros'), '6d')} "
              f"{show(get('open_nets'), '4d')} {show(get('drc'), '4d')} "
              f"{show(get('WC_setup'), '9.1f')} {show(get('WC_hold'), '8.1f')} "
              f"{show(get('BC_setup'), '9.1f')} {show(get('BC_hold'), '8.1f')}  "
              f"{'PASS' if not errors else 'FAIL'}")
        if get("macro_types") not in (None, "-", ""):
            print(f"{'':<16} macros {get('macro_types')}")
        for error in errors:
            print(f"{'':<16} {error}")
        if errors:
            failed.append(block)
    if failed:
        print(f"pnr: FAIL {' '.join(failed)}")
        return 1
    print(f"pnr: PASS {len(args.blocks)} blocks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
