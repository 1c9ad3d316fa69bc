#!/usr/bin/env python3
"""Synthesis report from the Yosys stat and OpenSTA outputs of each unit."""

import argparse
import glob
import json
import os
import re
import sys

CELL_SUFFIX = "_ASAP7_75t_R"
MACRO_PREFIXES = ("fakeram7_", "fakeregfile_")
WORST_PATHS = 5

# Lines of an OpenSTA path report
PATH_LINE = re.compile(r"(Startpoint|Endpoint|Path Group|Path Type): .*"
                       r"|\s+\(.*\)|Fanout\s+Cap\s+Slew\s+Delay\s+Time\s+Description|-+"
                       r"|\s+(-?[\d.]+\s+)+.*|No paths found\.")
SLACK_LINE = re.compile(r"\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)")


class ReportError(Exception):
    pass


def need(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} missing")
    return path


def read_units(path):
    units = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) != 4 or not fields[1].isdigit() or fields[3] not in ("unit", "chip"):
                raise ReportError(f"{path}:{number}: unparsed line '{line.strip()}'")
            units.append({"top": fields[0], "count": int(fields[1]),
                          "black_boxes": [] if fields[2] == "-" else fields[2].split(","),
                          "timed": fields[3] == "unit"})
    return units


def macro_areas(lib_dir):
    areas = {}
    for path in glob.glob(os.path.join(lib_dir, "fake*.lib")):
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        match = re.search(r"cell\s*\(\s*\"?(\w+)\"?\s*\)[^}]*?\barea\s*:\s*([0-9.]+)", text)
        if not match:
            raise ReportError(f"{path}: no cell area")
        areas[match.group(1)] = float(match.group(2))
    return areas


def read_stat(path, black_boxes, areas):
    """Cells, cell area, macros and black boxes by type from the design totals of
    stat -json."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    # The notes on the gzipped libraries come ahead of the JSON
    start = 0 if text.startswith("{") else text.find("\n{")
    if start < 0:
        raise ReportError(f"{path}: no JSON")
    for line in text[:start].splitlines():
        if not line.startswith("Found gzip magic in file"):
            raise ReportError(f"{path}: unparsed line '{line}'")
    stat = json.loads(text[start:])
    if "design" not in stat or "num_cells_by_type" not in stat["design"]:
        raise ReportError(f"{path}: no design totals")
    modules = {name.lstrip("\\") for name in stat["modules"]}
    design = stat["design"]
    cells = 0
    macros = {}
    boxes = {}
    for name, count in design["num_cells_by_type"].items():
        if name.endswith(CELL_SUFFIX):
            cells += count
        elif name.startswith(MACRO_PREFIXES):
            macros[name] = count
        elif name in black_boxes:
            boxes[name] = count
        elif name not in modules:
            raise ReportError(f"{path}: unmapped cell {name}")
    # A wrapper made only of black boxes has no area
    if "area" not in design and cells + len(macros) > 0:
        raise ReportError(f"{path}: no area")
    missing = set(macros) - set(areas)
    if missing:
        raise ReportError(f"{path}: no liberty area for {' '.join(sorted(missing))}")
    area = design.get("area", 0.0) - sum(areas[name] * count for name, count in macros.items())
    return cells, area, macros, boxes


def read_summary(path):
    values = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.fullmatch(r"(worst_slack|tns|failing_endpoints|slew_violations) (\S+)\n?",
                                 line)
            if not match:
                raise ReportError(f"{path}: unparsed line '{line.rstrip()}'")
            values[match.group(1)] = float(match.group(2))
    for key in ("worst_slack", "failing_endpoints"):
        if key not in values:
            raise ReportError(f"{path}: no {key}")
    # OpenSTA reports seconds
    return values["worst_slack"] * 1e12, int(values["failing_endpoints"])


def worst_paths(path):
    """The first paths of an OpenSTA path report, which lists the worst first."""
    paths = []
    start = end = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip():
                continue
            if not PATH_LINE.fullmatch(line):
                raise ReportError(f"{path}:{number}: unparsed line '{line}'")
            if line.startswith("Startpoint: "):
                start, end = line.split()[1], None
            elif line.startswith("Endpoint: "):
                end = line.split()[1]
            match = SLACK_LINE.fullmatch(line)
            if match:
                if start is None or end is None:
                    raise ReportError(f"{path}:{number}: slack without start and end point")
                paths.append((float(match.group(1)), start, end))
                if len(paths) == WORST_PATHS:
                    break
                start = end = None
    if not paths:
        raise ReportError(f"{path}: no paths")
    return paths


def check_sta_log(path, black_boxes):
    """Fail on an error or a module left unlinked other than the black boxes."""
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.search(r"module (\S+) not found\. Creating black box", line)
            if match and match.group(1) in black_boxes:
                continue
            if "Error" in line or "not found" in line or "unknown" in line.lower():
                raise ReportError(f"{path}: {line.strip()}")


def read_timing(out, black_boxes):
    check_sta_log(need(os.path.join(out, "sta.log")), black_boxes)
    slack, failing = read_summary(need(os.path.join(out, "sta_summary.txt")))
    return slack, failing, worst_paths(need(os.path.join(out, "sta_paths.txt")))


def path_lines(paths):
    return [f"  {'worst paths' if k == 0 else '':<18}{slack:>10.1f}  {start} -> {end}"
            for k, (slack, start, end) in enumerate(paths)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--lib-dir", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("only", nargs="*", help="units synthesized alone, without the whole design")
    args = parser.parse_args()

    lines = ["Slow corner at 384 MHz before placement (area in um2, slack in ps)",
             "Recovery, removal and reset-pin transitions are left out, because the flow "
             "buffers the reset tree only in placement.", ""]
    try:
        units = read_units(args.units)
        unknown = set(args.only) - {unit["top"] for unit in units}
        if unknown:
            raise ReportError(f"not in {args.units}: {' '.join(sorted(unknown))}")
        areas = macro_areas(args.lib_dir)
        totals = {"cells": 0, "area": 0.0, "macros": 0, "macro area": 0.0}
        for unit in units:
            if args.only and unit["top"] not in args.only:
                continue
            out = os.path.join(args.build, unit["top"])
            need(os.path.join(out, "yosys.log"))
            cells, area, macros, boxes = read_stat(need(os.path.join(out, "stat.json")),
                                                   unit["black_boxes"], areas)
            totals["cells"] += unit["count"] * cells
            totals["area"] += unit["count"] * area
            totals["macros"] += unit["count"] * sum(macros.values())
            totals["macro area"] += unit["count"] * sum(areas[name] * count
                                                        for name, count in macros.items())
            macro_text = ", ".join(f"{count} {name}" for name, count in sorted(macros.items()))
            box_text = ", ".join(f"{count} {name}" for name, count in sorted(boxes.items()))
            lines.append(f"{unit['top']} ({unit['count']} in cl_top)")
            lines.append(f"  {'cells':<18}{cells:>10,}")
            lines.append(f"  {'cell area':<18}{area:>10,.1f}")
            lines.append(f"  {'macros':<18}{macro_text or 'none'}")
            if boxes:
                lines.append(f"  {'units inside':<18}{box_text}")
            if unit["timed"]:
                slack, failing, paths = read_timing(out, unit["black_boxes"])
                lines.append(f"  {'worst slack':<18}{slack:>10.1f}")
                lines.append(f"  {'failing endpoints':<18}{failing:>10,}")
                lines += path_lines(paths)
            else:
                lines.append("  timed only in the whole design")
            lines.append("")

        chip_failing = 0
        if not args.only:
            slack, chip_failing, paths = read_timing(os.path.join(args.build, "chip"), [])
            lines.append(f"whole design: {totals['cells']:,} cells ({totals['area']:,.1f}), "
                         f"{totals['macros']:,} macros ({totals['macro area']:,.1f}), "
                         f"worst slack {slack:.1f}, {chip_failing:,} failing endpoints")
            lines += path_lines(paths)
    except (ReportError, KeyError, ValueError, OSError) as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 1

    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    if chip_failing:
        print(f"synth report: {chip_failing} failing endpoints in the whole design",
              file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
