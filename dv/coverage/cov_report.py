#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator coverage file."""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

KIND_PAGES = {"v_line": "line", "v_branch": "branch"}


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def parse_lines(spec, first):
    lines = set()
    if not spec:
        return {first}
    for part in spec.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines


def read_dat(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        fail(f"{path} is missing or empty")
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            fail(f"{path}: not a coverage file")
        for number, text in enumerate(handle, start=2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            keys = {}
            for field in match.group(1).split("\001")[1:]:
                if "\002" not in field:
                    fail(f"{path}:{number}: unparsed field")
                key, value = field.split("\002", 1)
                keys[key] = value
            for key in ("f", "l", "page"):
                if key not in keys:
                    fail(f"{path}:{number}: no '{key}' key")
            points.append((keys, int(match.group(2))))
    if not points:
        fail(f"{path} holds no points")
    return points


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            if len(fields) != 3 or not all(fields):
                fail(f"{path}:{number}: expected 'file | pattern | reason'")
            pattern = fields[1]
            region = pattern.startswith("region ")
            if region:
                pattern = pattern[len("region "):]
            # "span RE" takes a point when any line of its block matches
            span = pattern.startswith("span ")
            if span:
                pattern = pattern[len("span "):]
            # "only KIND LABEL RE" takes just the points of that kind and label
            only = None
            if pattern.startswith("only "):
                parts = pattern.split(" ", 3)
                if len(parts) != 4 or parts[1] not in KIND_PAGES.values():
                    fail(f"{path}:{number}: expected 'only line|branch LABEL RE'")
                only = (parts[1], parts[2])
                pattern = parts[3]
            rules.append({
                "where": f"{path}:{number}",
                "file": fields[0],
                "region": region,
                "span": span,
                "only": only,
                "pattern": re.compile(pattern),
                "reason": fields[2],
                "points": 0,
            })
    return rules


def read_cover_points(path):
    items = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            if len(fields) != 4 or not all(fields):
                fail(f"{path}:{number}: expected 'test | file | pattern | point'")
            items.append({
                "where": f"{path}:{number}",
                "test": fields[0],
                "file": fields[1],
                "pattern": re.compile(fields[2]),
                "point": fields[3],
            })
    return items


def rtl_files(path):
    # Paths of a list and of its nested -f lists start at the working folder
    files = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("-f "):
                files.extend(rtl_files(text[3:].strip()))
            elif text.endswith(".sv"):
                files.append(os.path.normpath(text))
    return files


class Tally:
    def __init__(self):
        self.hit = {"line": 0, "branch": 0}
        self.total = {"line": 0, "branch": 0}
        self.excluded = 0

    def add(self, other):
        for kind in self.hit:
            self.hit[kind] += other.hit[kind]
            self.total[kind] += other.total[kind]
        self.excluded += other.excluded

    def percent(self, kind):
        if self.total[kind] == 0:
            return None
        return 100.0 * self.hit[kind] / self.total[kind]

    def cells(self):
        out = []
        for kind in ("line", "branch"):
            value = self.percent(kind)
            text = "-" if value is None else f"{value:6.2f}%"
            out.append(f"{text:>8} {self.hit[kind]:>6}/{self.total[kind]:<6}")
        return "  ".join(out) + f"  {self.excluded:>5}"


def report(args):
    points = read_dat(args.dat)
    rules = read_exclusions(args.exclusions)
    listed = rtl_files(args.rtl_f)
    root = os.getcwd()
    sources = {}

    def source_line(name, number):
        if name not in sources:
            with open(name, encoding="utf-8", errors="replace") as handle:
                sources[name] = handle.read().split("\n")
        lines = sources[name]
        return lines[number - 1] if 0 < number <= len(lines) else ""

    # A region runs from its opening line to the matching `endif, or to the
    # endfunction when it opens a function
    def in_region(name, number, pattern):
        source_line(name, 1)
        depth = 0
        inside = False
        function = False
        for index, text in enumerate(sources[name][:number], start=1):
            if not inside and pattern.search(text):
                inside, depth = True, 0
                function = re.search(r"\bfunction\b", text) is not None
                if index == number:
                    return function
                continue
            if inside and function:
                if re.match(r"\s*endfunction\b", text):
                    inside = False
                    if index == number:
                        return True
                if index == number:
                    return inside
                continue
            if inside and re.match(r"\s*`if(n?def)?\b", text):
                depth += 1
            elif inside and re.match(r"\s*`endif\b", text):
                if depth == 0:
                    inside = False
                else:
                    depth -= 1
            if index == number:
                return inside
        return inside

    def matches(rule, name, line, kind, label, lines):
        if not fnmatch.fnmatch(name, rule["file"]):
            return False
        if rule["only"] and rule["only"] != (kind, label):
            return False
        if rule["span"]:
            return any(rule["pattern"].search(source_line(name, number)) for number in lines)
        if rule["region"]:
            return in_region(name, line, rule["pattern"])
        return bool(rule["pattern"].search(source_line(name, line)))

    # Instances of one module are already summed; parameter sets of one
    # module share the source, so their points are summed by position
    merged = {}
    outside = 0
    for keys, count in points:
        page = keys["page"].split("/")[0]
        if page not in KIND_PAGES:
            fail(f"unexpected coverage page {keys['page']}")
        name = os.path.normpath(os.path.relpath(keys["f"], root))
        if name not in listed:
            if name.startswith("rtl/"):
                fail(f"{name} has coverage points but is not in {args.rtl_f}")
            outside += 1
            continue
        line = int(keys["l"])
        key = (name, line, int(keys.get("n", 0)), KIND_PAGES[page], keys.get("o", ""))
        entry = merged.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += count
        entry["lines"] |= parse_lines(keys.get("S", ""), line)

    tallies = defaultdict(Tally)
    uncovered = defaultdict(list)
    excluded = []
    for (name, line, column, kind, label), entry in sorted(merged.items()):
        rule = next((r for r in rules if matches(r, name, line, kind, label, entry["lines"])),
                    None)
        tally = tallies[name]
        if rule:
            rule["points"] += 1
            tally.excluded += 1
            excluded.append(f"{name}:{line} {kind} {label}: {rule['reason']}")
            continue
        tally.total[kind] += 1
        if entry["count"] > 0:
            tally.hit[kind] += 1
        else:
            uncovered[name].append((min(entry["lines"]), max(entry["lines"]), kind, label,
                                    entry["lines"]))

    # Cover points of the test plan: the first line of the file matching the
    # pattern, and on it every point of the given kind and label ("*" for all)
    cover_lines = []
    cover_missed = 0
    for item in read_cover_points(args.cover_points) if args.cover_points else []:
        name = item["file"]
        if not os.path.isfile(name):
            fail(f"{item['where']}: no file {name}")
        source_line(name, 1)
        line = next((index for index, text in enumerate(sources[name], start=1)
                     if item["pattern"].search(text)), None)
        # Points of that line, or else the block that holds it
        here = [(key, entry) for key, entry in merged.items()
                if line and key[0] == name and key[1] == line]
        if not here:
            around = [(key, entry) for key, entry in merged.items()
                      if line and key[0] == name and line in entry["lines"]]
            least = min((len(entry["lines"]) for _, entry in around), default=0)
            here = [(key, entry) for key, entry in around if len(entry["lines"]) == least]
        found = [(key, entry) for key, entry in here
                 if item["point"] == "*" or f"{key[3]} {key[4]}" == item["point"]]
        if not found:
            state = "NO POINT"
        elif all(entry["count"] > 0 for _, entry in found):
            state = "hit " + ",".join(str(entry["count"]) for _, entry in found)
        else:
            state = "MISSED"
        if not state.startswith("hit"):
            cover_missed += 1
        cover_lines.append(f"{state:<16} {item['test']:<52} {name}:{line or '?'} {item['point']}")

    stale = [r for r in rules if r["points"] == 0]
    for rule in stale:
        print(f"coverage: {rule['where']}: exclusion matches no point", file=sys.stderr)

    # Per file, per unit (folder under rtl) and in total
    header = f"{'':<34}{'line':>22}  {'branch':>21}  {'excl':>5}"
    out = ["Line and branch coverage of the RTL, top-level tests, Z = 256", "",
           header]
    units = defaultdict(Tally)
    total = Tally()
    no_points = []
    for name in listed:
        if name not in tallies:
            no_points.append(name)
            continue
        tally = tallies[name]
        unit = name.split("/")[1]
        units[unit].add(tally)
        total.add(tally)
        out.append(f"{name:<34}{tally.cells()}")
    out += ["", header]
    for unit in sorted(units):
        out.append(f"{'rtl/' + unit:<34}{units[unit].cells()}")
    out += ["", f"{'total':<34}{total.cells()}", ""]
    if no_points:
        out.append("files without coverage points: " + " ".join(no_points))
    out.append(f"testbench points left out: {outside}")
    out.append(f"excluded points: {total.excluded} (listed in {args.uncovered})")
    line_percent = total.percent("line")
    branch_percent = total.percent("branch")
    if line_percent is None or branch_percent is None:
        fail("no RTL points in the coverage file")
    if cover_lines:
        out += ["", "Cover points of the test plan", ""] + cover_lines + [""]
        out.append(f"cover points missed {cover_missed} of {len(cover_lines)}")
    out.append(f"total line {line_percent:.2f}% branch {branch_percent:.2f}%")

    # Uncovered areas: runs of uncovered points at most three lines apart
    areas = []
    for name, items in uncovered.items():
        items.sort()
        current = None
        for first, last, kind, label, lines in items:
            if current and first <= current["last"] + 3:
                current["last"] = max(current["last"], last)
                current["lines"] |= lines
                current["points"] += 1
            else:
                current = {"file": name, "first": first, "last": last, "lines": set(lines),
                           "points": 1}
                areas.append(current)
    areas.sort(key=lambda a: (-len(a["lines"]), -a["points"], a["file"], a["first"]))
    listing = ["Uncovered areas, largest first (lines, points, place, first line)", ""]
    for area in areas:
        text = source_line(area["file"], area["first"]).strip()
        listing.append(f"{len(area['lines']):>4} {area['points']:>3}  "
                       f"{area['file']}:{area['first']}-{area['last']}  {text[:70]}")
    listing += ["", "Excluded points", ""] + excluded
    with open(args.uncovered, "w", encoding="utf-8") as handle:
        handle.write("\n".join(listing) + "\n")

    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")
    if stale:
        os.remove(args.out)
        fail("stale exclusions")


def check(args):
    try:
        with open(args.summary, encoding="utf-8") as handle:
            text = handle.read()
    except OSError:
        fail(f"{args.summary} is missing")
    match = re.search(r"^total line ([0-9.]+)% branch ([0-9.]+)%$", text, re.M)
    if not match:
        fail(f"{args.summary}: no total line")
    cover = re.search(r"^cover points missed (\d+) of (\d+)$", text, re.M)
    if not cover:
        fail(f"{args.summary}: no cover point line")
    line_percent, branch_percent = float(match.group(1)), float(match.group(2))
    faults = [f"{kind} {value:.2f}% is under {args.min:g}%" for kind, value in
              (("line", line_percent), ("branch", branch_percent)) if value < args.min]
    if int(cover.group(1)):
        faults.append(f"{cover.group(1)} of {cover.group(2)} cover points missed")
    if faults:
        fail(", ".join(faults))
    print(f"coverage: line {line_percent:.2f}%, branch {branch_percent:.2f}%, "
          f"all {cover.group(2)} cover points hit")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dat")
    parser.add_argument("--exclusions")
    parser.add_argument("--rtl-f")
    parser.add_argument("--uncovered")
    parser.add_argument("--out")
    parser.add_argument("--cover-points")
    parser.add_argument("--check", action="store_true")
    parser.add_argument("--summary")
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()
    if args.check:
        check(args)
    else:
        for option in ("dat", "exclusions", "rtl_f", "uncovered", "out"):
            if getattr(args, option) is None:
                fail(f"--{option.replace('_', '-')} is needed")
        report(args)


if __name__ == "__main__":
    main()
