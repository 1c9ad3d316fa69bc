#!/usr/bin/env python3
"""Build the synthesis report from the Yosys, OpenSTA and slang outputs."""

import argparse
import glob
import json
import os
import re
import sys

RAM_WRAPPERS = ("cl_ram_1p", "cl_ram_1r1w")
MACRO_PREFIXES = ("fakeram7_", "fakeregfile_")
WORST_PATHS = 10
MAX_TRANSITION_PS = 320.0


class ReportError(Exception):
    pass


def read_units(path):
    units = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 4 or not fields[1].isdigit() or fields[3] not in ("unit", "chip"):
                raise ReportError(f"{path}:{number}: cannot parse '{text}'")
            black_boxes = [] if fields[2] == "-" else fields[2].split(",")
            units.append({"top": fields[0], "count": int(fields[1]), "black_boxes": black_boxes,
                          "timed": fields[3] == "unit"})
    return units


def macro_areas(lib_dir):
    areas = {}
    for path in sorted(glob.glob(os.path.join(lib_dir, "fake*.lib"))):
        name = None
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if match:
                    name = match.group(1)
                match = re.match(r"\s*area\s*:\s*([0-9.]+)\s*;", line)
                if match and name:
                    areas[name] = float(match.group(1))
                    name = None
    if not areas:
        raise ReportError(f"no macro areas found in {lib_dir}")
    return areas


def read_time(path):
    """Peak memory in MiB and wall time in seconds from GNU time -v."""
    peak = wall = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.search(r"Maximum resident set size \(kbytes\): (\d+)", line)
            if match:
                peak = int(match.group(1)) / 1024.0
            match = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", line)
            if match:
                seconds = 0.0
                for part in match.group(1).split(":"):
                    seconds = seconds * 60 + float(part)
                wall = seconds
    if peak is None or wall is None:
        raise ReportError(f"{path}: no peak memory or wall time")
    return peak, wall


# Cell counts and areas

def unit_stat(path, top, black_boxes):
    # The Yosys log notes on reading the gzipped libraries precede the JSON
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    start = text.find("\n{")
    for line in text[:start].splitlines():
        if not line.startswith("Found gzip magic in file"):
            raise ReportError(f"{path}: unparsed line '{line}'")
    stat = json.loads(text[start:])
    modules = {name.lstrip("\\"): body for name, body in stat["modules"].items()}
    if top not in modules:
        raise ReportError(f"{path}: top module {top} missing")

    totals = {}

    def walk(module):
        if module in totals:
            return totals[module]
        # Yosys gives each module's area with its submodules included
        body = modules[module]
        cells = 0
        macros = {}
        # A module of black boxes alone has no area entry
        if "area" in body:
            area = float(body["area"])
        elif all(cell_type.lstrip("\\") in black_boxes for cell_type in body["num_cells_by_type"]):
            area = 0.0
        else:
            raise ReportError(f"{path}: no area for {module}")
        for cell_type, count in body["num_cells_by_type"].items():
            cell_type = cell_type.lstrip("\\")
            if cell_type in modules:
                sub_cells, _, sub_macros = walk(cell_type)
                cells += count * sub_cells
                for name, number in sub_macros.items():
                    macros[name] = macros.get(name, 0) + count * number
            elif cell_type in black_boxes:
                continue
            elif cell_type.startswith(MACRO_PREFIXES):
                macros[cell_type] = macros.get(cell_type, 0) + count
            elif cell_type.endswith("_ASAP7_75t_R"):
                cells += count
            else:
                raise ReportError(f"{path}: unmapped cell {cell_type} in {module}")
        totals[module] = (cells, area, macros)
        return totals[module]

    cells, area, macros = walk(top)
    wrappers = {}
    for module in modules:
        if module.startswith(RAM_WRAPPERS) and "$" in module:
            wrappers[module.split("$", 1)[1]] = walk(module)[2]
    return cells, area, macros, wrappers


# Memories from the elaborated design

def ast_memories(path, unit_tops):
    with open(path, encoding="utf-8") as handle:
        design = json.load(handle)["design"]
    bodies = {}

    def index(node):
        if isinstance(node, dict):
            if node.get("kind") == "Instance" and isinstance(node.get("body"), dict):
                bodies[str(node["body"]["addr"])] = node["body"]
            for value in node.values():
                index(value)
        elif isinstance(node, list):
            for value in node:
                index(value)

    index(design)

    def body_of(instance):
        body = instance["body"]
        return body if isinstance(body, dict) else bodies[body.split()[0]]

    memories = []

    def params(members):
        return {m["name"]: m.get("value") for m in members if m["kind"] == "Parameter"}

    def number(value):
        match = re.fullmatch(r"(?:\d+'[sS]?[dD])?(\d+)", str(value))
        if not match:
            raise ReportError(f"{path}: cannot read parameter value {value}")
        return int(match.group(1))

    def walk(node, path_names, unit):
        kind = node.get("kind")
        if kind == "Instance":
            body = body_of(node)
            names = path_names + [node["name"]]
            if body["name"] in RAM_WRAPPERS:
                top = params(body["members"])
                blocks = [m for m in body["members"]
                          if m["kind"] == "GenerateBlock" and not m.get("isUninstantiated")]
                if len(blocks) != 1:
                    raise ReportError(f"{'.'.join(names)}: no single RAM implementation")
                entry = {
                    "path": ".".join(names),
                    "unit": unit,
                    "wrapper": body["name"],
                    "depth": number(top["DEPTH"]),
                    "width": number(top["WIDTH"]),
                    "style": blocks[0]["name"],
                }
                if blocks[0]["name"] == "g_macro":
                    local = params(blocks[0]["members"])
                    entry["tiles"] = number(local["Rows"]) * number(local["Cols"])
                    entry["rows"] = number(local["Rows"])
                    entry["cols"] = number(local["Cols"])
                memories.append(entry)
                return
            if body["name"] in unit_tops and unit is None:
                unit = (body["name"], names)
            for member in body.get("members", []):
                walk(member, names, unit)
        elif kind == "GenerateBlock":
            if not node.get("isUninstantiated"):
                for member in node.get("members", []):
                    walk(member, path_names + [node["name"]], unit)
        elif kind == "GenerateBlockArray":
            for block in node.get("members", []):
                if block.get("kind") == "GenerateBlock" and not block.get("isUninstantiated"):
                    name = f"{node['name']}[{block.get('constructIndex')}]"
                    for member in block.get("members", []):
                        walk(member, path_names + [name], unit)
        elif kind in ("Root", "CompilationUnit"):
            for member in node.get("members", []):
                walk(member, path_names, unit)

    walk(design, [], None)
    if not memories:
        raise ReportError(f"{path}: no RAM wrappers found")
    return memories


# Timing paths

PATH_LINE_PATTERNS = [
    r"Startpoint: .*",
    r"Endpoint: .*",
    r"\s+\((rising|falling) edge-triggered flip-flop clocked by \w+\)",
    r"\s+\((input|output) port clocked by \w+\)",
    r"\s+\(.*\)",
    r"Path Group: \S+",
    r"Path Type: (max|min)",
    r"Fanout\s+Cap\s+Slew\s+Delay\s+Time\s+Description",
    r"-+",
    r"\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+clock \w+ \((rise|fall) edge\)",
    r"\s+[-\d.]+\s+[-\d.]+\s+clock network delay \(ideal\)",
    r"\s+[-\d.]+\s+[-\d.]+\s+clock (uncertainty|reconvergence pessimism)",
    r"\s+[-\d.]+\s+[-\d.]+\s+(library setup time|library hold time|output external delay)",
    r"\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[v^] \S+ \((in|out)\)",
    r"\s+[-\d.]+\s+[-\d.]+\s+(data arrival time|data required time)",
    r"\s+[-\d.]+\s+(data arrival time|data required time)",
    r"\s+[-\d.]+\s+[-\d.]+\s+[v^] \S+ \(\S+\)",
    r"\s+[-\d.]+\s+[v^] \S+ \(\S+\)",
    r"\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[v^] \S+ \(\S+\)",
    r"\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[v^] \S+ \(\S+\)",
    r"\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[v^] \S+ \(\S+\)",
    r"\s+[-\d.]+\s+slack \((MET|VIOLATED)\)",
    r"\s+[-\d.]+\s+[-\d.]+\s+time borrowed from endpoint",
    r"\s+[-\d.]+\s+[-\d.]+\s+([v^] )?input external delay",
    r"\s+\d+\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[v^] \S+ \(\S+\)",
    r"\s+\d+\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[v^] \S+ \((in|out)\)",
    r"\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[v^] \S+ \(in\)",
    r"No paths found\.",
]
PATH_LINE_RES = [re.compile(pattern + r"\s*$") for pattern in PATH_LINE_PATTERNS]
PIN_RE = re.compile(r"\s[v^] (\S+) \((\S+)\)\s*$")


def module_of(pin):
    """Hierarchical prefix of a pin or instance name."""
    instance = pin.rsplit("/", 1)[0] if "/" in pin else pin
    parts = instance.split("/")
    return "/".join(parts[:-1]) if len(parts) > 1 else "."


def read_paths(path):
    paths = []
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if not text.strip():
                continue
            if not any(regex.match(text) for regex in PATH_LINE_RES):
                raise ReportError(f"{path}:{number}: unparsed line '{text}'")
            if text.startswith("Startpoint: "):
                current = {"start": text.split(": ", 1)[1].split(" ")[0],
                           "cells": [], "modules": [], "slew": 0.0, "worst_net": None}
                paths.append(current)
                continue
            if current is None:
                continue
            if text.startswith("Endpoint: "):
                current["end"] = text.split(": ", 1)[1].split(" ")[0]
                continue
            match = re.match(r"\s+([-\d.]+)\s+slack \((MET|VIOLATED)\)", text)
            if match:
                current["slack"] = float(match.group(1))
                continue
            if "slack" not in current and "data arrival time" not in text:
                match = PIN_RE.search(text)
                if match and "data required" not in current:
                    numbers = text[:match.start()].split()
                    if len(numbers) == 5:
                        fanout, cap, slew = int(numbers[0]), float(numbers[1]), float(numbers[2])
                        if slew > current["slew"]:
                            current["slew"] = slew
                            current["worst_net"] = (match.group(1), fanout, cap)
                if match and match.group(2) not in ("in", "out") and "data required" not in current:
                    pin, cell = match.groups()
                    instance = pin.rsplit("/", 1)[0]
                    if current["cells"] and current["cells"][-1][0] == instance:
                        continue
                    current["cells"].append((instance, cell))
                    module = module_of(pin)
                    if not current["modules"] or current["modules"][-1] != module:
                        current["modules"].append(module)
            if "data arrival time" in text:
                current["data required"] = True
    for entry in paths:
        if "end" not in entry or "slack" not in entry:
            raise ReportError(f"{path}: path from {entry['start']} has no end or slack")
    return paths


def read_summary(path):
    values = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            match = re.fullmatch(r"(worst_slack|tns|failing_endpoints|slew_violations) (\S+)\n?",
                                 line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line '{line.rstrip()}'")
            values[match.group(1)] = float(match.group(2))
    for key in ("worst_slack", "tns", "failing_endpoints", "slew_violations"):
        if key not in values:
            raise ReportError(f"{path}: no {key}")
    # OpenSTA reports seconds
    values["worst_slack"] *= 1e12
    values["tns"] *= 1e12
    values["failing_endpoints"] = int(values["failing_endpoints"])
    values["slew_violations"] = int(values["slew_violations"])
    return values


def check_sta_log(path, black_boxes):
    """Fail on any error or unlinked module other than the declared black boxes."""
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.search(r"module (\S+) not found\. Creating black box", line)
            if match and match.group(1) in black_boxes:
                continue
            if "Error" in line or "not found" in line or "unknown" in line.lower():
                raise ReportError(f"{path}: {line.strip()}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--ast", required=True)
    parser.add_argument("--lib-dir", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    lines = []
    try:
        units = read_units(args.units)
        areas = macro_areas(args.lib_dir)
        unit_tops = {unit["top"] for unit in units if unit["top"] != "cl_top"}
        rows = []
        unit_wrappers = {}
        timing = []
        for unit in units:
            out = os.path.join(args.build, unit["top"])
            needed = ["stat.json", "yosys.time"]
            if unit["timed"]:
                needed += ["sta_summary.txt", "sta_paths.txt", "sta.time", "sta.log"]
            for name in needed:
                if not os.path.isfile(os.path.join(out, name)):
                    raise ReportError(f"{out}/{name} missing")
            cells, area, macros, wrappers = unit_stat(
                os.path.join(out, "stat.json"), unit["top"], unit["black_boxes"])
            macro_area = sum(areas[name] * count for name, count in macros.items())
            peak, wall = read_time(os.path.join(out, "yosys.time"))
            summary = None
            if unit["timed"]:
                check_sta_log(os.path.join(out, "sta.log"), unit["black_boxes"])
                summary = read_summary(os.path.join(out, "sta_summary.txt"))
                paths = read_paths(os.path.join(out, "sta_paths.txt"))
                timing.append((unit, summary, paths))
            unit_wrappers[unit["top"]] = wrappers
            rows.append((unit, cells, area - macro_area, macro_area, sum(macros.values()),
                         peak, wall, summary))

        # Whole design, linked from the unit netlists
        chip_out = os.path.join(args.build, "chip")
        for name in ("sta_summary.txt", "sta_paths.txt", "sta.time", "sta.log"):
            if not os.path.isfile(os.path.join(chip_out, name)):
                raise ReportError(f"{chip_out}/{name} missing")
        check_sta_log(os.path.join(chip_out, "sta.log"), [])
        chip_summary = read_summary(os.path.join(chip_out, "sta_summary.txt"))
        chip_paths = read_paths(os.path.join(chip_out, "sta_paths.txt"))
        chip_peak, chip_wall = read_time(os.path.join(chip_out, "sta.time"))

        # Units
        lines.append("Units (cells and areas are per instance, area in um2)")
        lines.append(f"{'unit':<16}{'inst':>5}{'cells':>10}{'cell area':>12}{'macros':>8}"
                     f"{'macro area':>12}{'wns ps':>10}{'fail':>7}{'yosys MiB':>11}{'min':>6}")
        total_cells = total_area = total_macro_area = 0.0
        total_macros = 0
        for unit, cells, cell_area, macro_area, macro_count, peak, wall, summary in rows:
            slack = f"{summary['worst_slack']:.1f}" if summary else "-"
            failing = f"{summary['failing_endpoints']}" if summary else "-"
            lines.append(f"{unit['top']:<16}{unit['count']:>5}{cells:>10}{cell_area:>12.1f}"
                         f"{macro_count:>8}{macro_area:>12.1f}{slack:>10}"
                         f"{failing:>7}{peak:>11.0f}{wall / 60:>6.1f}")
            total_cells += unit["count"] * cells
            total_area += unit["count"] * cell_area
            total_macro_area += unit["count"] * macro_area
            total_macros += unit["count"] * macro_count
        lines.append(f"{'cl_top total':<21}{int(total_cells):>10}{total_area:>12.1f}"
                     f"{total_macros:>8}{total_macro_area:>12.1f}")
        lines.append("")

        # Memories
        memories = ast_memories(args.ast, unit_tops)
        lines.append("Memories (words x bits, macro area in um2)")
        lines.append(f"{'instance':<52}{'words':>6}{'bits':>6}  {'macro':<20}{'count':>6}"
                     f"{'area':>10}")
        for memory in memories:
            if memory["unit"] is None:
                raise ReportError(f"{memory['path']}: not inside a synthesized unit")
            unit_top, unit_names = memory["unit"]
            relative = memory["path"].split(".")[len(unit_names):]
            key = ".".join([unit_top] + relative)
            wrappers = unit_wrappers.get(unit_top, {})
            if key not in wrappers:
                raise ReportError(f"{memory['path']}: wrapper {key} not in the {unit_top} netlist")
            found = wrappers[key]
            if memory["style"] == "g_flop":
                if found:
                    raise ReportError(f"{memory['path']}: flop array holds macros {found}")
                macro, count, area = "flops", 0, 0.0
            else:
                if len(found) != 1:
                    raise ReportError(f"{memory['path']}: expected one macro kind, got {found}")
                macro, count = next(iter(found.items()))
                if count != memory["tiles"]:
                    raise ReportError(f"{memory['path']}: {count} macros in the netlist, "
                                      f"{memory['tiles']} in the RTL")
                area = count * areas[macro]
            lines.append(f"{memory['path']:<52}{memory['depth']:>6}{memory['width']:>6}  "
                         f"{macro:<20}{count:>6}{area:>10.1f}")
        lines.append("")

        # Worst paths
        lines.append("Whole design (cl_top linked from the unit netlists)")
        lines.append(f"worst slack {chip_summary['worst_slack']:.1f} ps, "
                     f"{chip_summary['failing_endpoints']} failing endpoints, "
                     f"TNS {chip_summary['tns']:.1f} ps, "
                     f"OpenSTA {chip_peak:.0f} MiB in {chip_wall / 60:.1f} min")
        if not chip_paths:
            raise ReportError("whole design: no timing paths")
        failing = [entry for entry in chip_paths if entry["slack"] < 0]
        if len(failing) != min(chip_summary["failing_endpoints"], len(chip_paths)):
            raise ReportError(f"whole design: {len(failing)} failing paths listed, "
                              f"{chip_summary['failing_endpoints']} failing endpoints")
        over = [entry for entry in failing if entry["slew"] > MAX_TRANSITION_PS]
        within = [entry for entry in failing if entry["slew"] <= MAX_TRANSITION_PS]
        lines.append(f"{chip_summary['slew_violations']} pins over the {MAX_TRANSITION_PS} ps "
                     f"maximum transition")
        lines.append(f"{len(over)} failing endpoints have a net over the maximum transition "
                     f"on their path (a buffer tree or duplicated register is missing), "
                     f"{len(within)} fail on logic depth alone")
        for title, group in (("Over the maximum transition", over),
                             ("Logic depth", within)):
            lines.append(f"{title}: worst endpoints, one per start and end register name")
            shown = set()
            for entry in group:
                key = (re.sub(r"\[\d+\]", "", entry["start"]), re.sub(r"\[\d+\]", "", entry["end"]))
                if key in shown:
                    continue
                shown.add(key)
                cells = [cell.replace("_ASAP7_75t_R", "") for _, cell in entry["cells"]]
                lines.append(f"  {entry['slack']:>8.1f}  {entry['start']} -> {entry['end']}")
                lines.append(f"            {len(cells)} cells through {' > '.join(entry['modules'])}")
                lines.append(f"            {' '.join(cells)}")
                if entry["worst_net"]:
                    pin, fanout, cap = entry["worst_net"]
                    lines.append(f"            slowest net at {pin}: fanout {fanout}, {cap:.0f} fF, "
                                 f"slew {entry['slew']:.0f} ps")
                if len(shown) == WORST_PATHS:
                    break
        lines.append("")
        lines.append(f"Worst paths per unit alone (slack in ps, one per start and end register "
                     f"name, up to {WORST_PATHS})")
        for unit, summary, paths in timing:
            lines.append(f"{unit['top']}: worst slack {summary['worst_slack']:.1f} ps, "
                         f"{summary['failing_endpoints']} failing endpoints, "
                         f"TNS {summary['tns']:.1f} ps")
            if not paths:
                raise ReportError(f"{unit['top']}: no timing paths")
            shown = set()
            for entry in paths:
                key = (re.sub(r"\[\d+\]", "", entry["start"]), re.sub(r"\[\d+\]", "", entry["end"]))
                if key in shown:
                    continue
                shown.add(key)
                lines.append(f"  {entry['slack']:>8.1f}  {entry['start']} -> {entry['end']}")
                modules = [unit["top"] if module == "." else f"{unit['top']}/{module}"
                           for module in entry["modules"]]
                cells = [cell.replace("_ASAP7_75t_R", "") for _, cell in entry["cells"]]
                lines.append(f"            {len(cells)} cells through {' > '.join(modules)}")
                lines.append(f"            {' '.join(cells)}")
                if len(shown) == WORST_PATHS:
                    break
        lines.append("")
    except (ReportError, KeyError, ValueError, OSError, json.JSONDecodeError) as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 1

    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    print("\n".join(lines))

    # The report is complete, but the design misses 384 MHz
    if chip_summary["failing_endpoints"] > 0:
        print(f"synth report: {chip_summary['failing_endpoints']} failing endpoints in the "
              f"whole design", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
