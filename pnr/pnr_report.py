#!/usr/bin/env python3
"""Table of the layout results of each unit from the flow's own metrics."""
import argparse
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")


def read_units(path):
    units = []
    with open(path) as f:
        for line in f:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                units.append(fields)
    return units


def metrics(log_dir):
    values = {}
    for path in sorted(glob.glob(os.path.join(log_dir, "*.json"))):
        try:
            with open(path) as f:
                values.update(json.load(f))
        except (OSError, ValueError):
            pass
    return values


def read_text(path):
    try:
        with open(path) as f:
            return f.read()
    except OSError:
        return ""


def die_size(results_dir):
    # DIEAREA of the final DEF, in database units
    path = os.path.join(results_dir, "6_final.def")
    if not os.path.exists(path):
        return None
    units = 1000
    with open(path) as f:
        for line in f:
            match = re.match(r"UNITS DISTANCE MICRONS (\d+)", line)
            if match:
                units = int(match.group(1))
            match = re.match(r"DIEAREA \( (-?\d+) (-?\d+) \) \( (-?\d+) (-?\d+) \)", line)
            if match:
                x0, y0, x1, y1 = (int(v) for v in match.groups())
                return (x1 - x0) / units, (y1 - y0) / units
    return None


def stage(log_dir):
    logs = sorted(glob.glob(os.path.join(log_dir, "[0-9]_*.log")))
    return "last stage " + os.path.basename(logs[-1]).split(".")[0] if logs else "not started"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--rst", action="store_true", help="a list-table for the documents")
    parser.add_argument("only", nargs="*")
    args = parser.parse_args()

    header = ["unit", "build", "cells", "macros", "die (um)"]
    header += [f"insertion {corner} (ps)" for corner in CORNERS] + ["port clock in/out (ps)"]
    for corner in CORNERS:
        header += [f"setup {corner} (ps)", f"hold {corner} (ps)"]
    header += ["routed nets", "DRC", "run (min)", "result"]
    rows = [header]
    status = 0
    for name, unit, top, z, params, defines, *_ in read_units(args.units):
        if args.only and name not in args.only and unit not in args.only:
            continue
        base = os.path.join(args.work, name)
        log_dir = os.path.join(base, "logs", "asap7", name, "base")
        results_dir = os.path.join(base, "results", "asap7", name, "base")
        build = ", ".join(([] if name == top else [name]) + [top, f"Z = {z}"]
                          + [o for o in (params, defines) if o != "-"])
        value = metrics(log_dir)
        try:
            with open(os.path.join(base, "seconds_base")) as f:
                minutes = f"{int(f.read()) / 60:.0f}"
        except (OSError, ValueError):
            minutes = "-"
        if "finish__design__instance__count" not in value:
            rows.append([unit, build] + ["-"] * (len(header) - 3) + [f"no result ({stage(log_dir)})"])
            status = 1
            continue

        cells = value["finish__design__instance__count__stdcell"]
        macros = value["finish__design__instance__count__macros"]
        size = die_size(results_dir)
        die = f"{size[0]:.1f} x {size[1]:.1f}" if size else "missing"
        # Insertion delays of the routed tree, else of the tree after its synthesis
        tree = "finish" if "finish__clock__insertion__min__corner:WC" in value else "cts"
        insertion = []
        for corner in CORNERS:
            earliest = value.get(f"{tree}__clock__insertion__min__corner:{corner}")
            latest = value.get(f"{tree}__clock__insertion__max__corner:{corner}")
            insertion.append("-" if earliest is None else f"{earliest:.1f} to {latest:.1f}")
        # Hold refers to one flip-flop's clock pin, in and out, at each corner;
        # setup takes one latency for inputs and one for outputs
        hold = []
        for corner in CORNERS:
            hold_in = value.get(f"{tree}__port_clock__hold__min__corner:{corner}")
            hold_out = value.get(f"{tree}__port_clock__hold__max__corner:{corner}")
            if hold_in is not None:
                hold.append(f"{corner} {hold_in:.1f}/{hold_out:.1f}")
        setup_in = value.get(f"{tree}__port_clock__setup__in")
        setup_out = value.get(f"{tree}__port_clock__setup__out")
        if hold and setup_in is not None:
            insertion.append(f"hold {', '.join(hold)}; setup {setup_in:.1f}/{setup_out:.1f}")
        else:
            insertion.append("ideal, 0")
        slacks = []
        for corner in CORNERS:
            for check in ("setup", "hold"):
                slacks.append(value.get(f"finish__timing__{check}__ws__corner:{corner}"))
        nets = value.get("detailedroute__route__net")
        # The flow stops after detailed routing if a net is left unrouted
        unrouted = "unrouted" in read_text(os.path.join(log_dir, "5_2_route.log"))
        drc = value.get("detailedroute__route__drc_errors")

        problems = []
        if any(s is None for s in slacks):
            problems.append("corner slack missing")
        elif min(slacks) < 0:
            problems.append("negative slack")
        if drc is None or nets is None:
            problems.append("route metrics missing")
        elif drc > 0:
            problems.append(f"{drc} DRC")
        if unrouted:
            problems.append("unrouted nets")
        if problems:
            status = 1
        rows.append([unit, build, f"{cells:,}", str(macros), die] + insertion
                    + ["-" if s is None else f"{s:.1f}" for s in slacks]
                    + ["-" if nets is None else f"{nets:,}", "-" if drc is None else str(drc),
                       minutes, ", ".join(problems) or "pass"])

    if args.rst:
        print(".. list-table::\n   :header-rows: 1\n")
        for row in rows:
            for i, cell in enumerate(row):
                print(("   * - " if i == 0 else "     - ") + cell)
        return status

    widths = [max(len(row[i]) for row in rows) for i in range(len(header))]
    for row in rows:
        print("| " + " | ".join(cell.ljust(width) for cell, width in zip(row, widths)) + " |")
        if row is header:
            print("|" + "|".join("-" * (width + 2) for width in widths) + "|")
    return status


if __name__ == "__main__":
    sys.exit(main())
