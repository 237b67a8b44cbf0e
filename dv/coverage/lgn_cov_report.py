#!/usr/bin/env python3
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

USAGE = "usage: lgn_cov_report.py DATABASE_DIR REPORT_DIR"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
EXCLUSIONS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "exclusions.txt")

# Shipped RTL only: the bound checkers and the behavioural RAM models are left out
SHIPPED = re.compile(r"^rtl/(lib/)?lgn_\w+\.sv$")
SIM_ONLY = re.compile(r"^rtl/lib/lgn_(ram_\w+|fault_pkg)\.sv$")


def fail(message):
    print(f"COVERAGE FAILED: {message}")
    sys.exit(1)


def squeeze(text):
    return " ".join(text.split())


def read_exclusions():
    lines = {}
    bins = {}
    if not os.path.isfile(EXCLUSIONS):
        fail(f"missing exclusion file {EXCLUSIONS}")
    with open(EXCLUSIONS) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 3 or not all(fields):
                fail(f"exclusions line {number} is not 'where | text | reason'")
            where, match, reason = fields
            if where == "cover":
                bins[match] = [reason, 0]
            else:
                lines[(where, squeeze(match))] = [reason, 0]
    return lines, bins


def span(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return sorted(lines)


def parse(path):
    """Yields (keys, count) of every point in a Verilator coverage database."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            fail(f"{path} is not a coverage database")
        for number, raw in enumerate(handle, 2):
            match = pattern.match(raw.rstrip("\n"))
            if not match:
                fail(f"{path}:{number} cannot be parsed")
            keys = {}
            for field in match.group(1).split("\x01")[1:]:
                key, _, value = field.partition("\x02")
                keys[key] = value
            yield keys, int(match.group(2))


def main():
    if len(sys.argv) != 3:
        print(USAGE)
        sys.exit(2)
    database_dir, report_dir = sys.argv[1], sys.argv[2]
    databases = sorted(glob.glob(os.path.join(database_dir, "*.dat")))
    if not databases:
        fail(f"no coverage database in {database_dir}")
    empty = [path for path in databases if os.path.getsize(path) == 0]
    if empty:
        fail(f"{len(empty)} empty databases, first {empty[0]}")
    os.makedirs(report_dir, exist_ok=True)

    # MERGE
    merged = os.path.join(report_dir, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + databases,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        fail("verilator_coverage could not merge the databases:\n" + result.stderr)
    annotated = os.path.join(report_dir, "annotated")
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                    merged], capture_output=True, text=True)

    # POINTS
    # A point is hit when any instance hit it, so each build's copies count once
    code_points = {}
    cover_bins = defaultdict(int)
    sources = {}
    for keys, count in parse(merged):
        kind = keys.get("t")
        if kind in ("line", "branch"):
            path = keys.get("f", "")
            if not SHIPPED.match(path) or SIM_ONLY.match(path):
                continue
            if kind == "line":
                # A line point is a block, and it names the source lines that it spans
                for line in span(keys.get("S", keys["l"])):
                    point = (path, line, "", kind, "")
                    code_points[point] = code_points.get(point, 0) + count
            else:
                point = (path, int(keys["l"]), keys.get("n", ""), kind, keys.get("o", ""))
                code_points[point] = code_points.get(point, 0) + count
        elif kind == "covergroup":
            cover_bins[keys["h"]] += count
    if not code_points:
        fail("no line or branch point of the shipped RTL in the databases")

    exclusions, bin_waivers = read_exclusions()
    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    holes = []
    for (path, line, column, kind, comment), count in sorted(code_points.items()):
        if path not in sources:
            with open(path, encoding="utf-8") as handle:
                sources[path] = handle.read().split("\n")
        text = squeeze(sources[path][line - 1]) if line <= len(sources[path]) else ""
        unit = os.path.basename(path)[:-3]
        waived = None
        for (where, match), entry in exclusions.items():
            if where == path and match in text:
                waived = entry
                break
        if waived is not None:
            waived[1] += 1
            units[unit]["excluded"] += 1
            continue
        units[unit][kind][1] += 1
        if count > 0:
            units[unit][kind][0] += 1
        else:
            holes.append(f"{path}:{line} {kind} {comment}: {text}")

    unused = [f"{where} | {match}" for (where, match), entry in exclusions.items() if entry[1] == 0]
    if unused:
        fail("exclusions that match no point: " + "; ".join(unused))

    # REPORT
    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    rows = ["| Unit | Lines | Branches | Excluded points |", "|---|---|---|---|"]
    total = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(units):
        figures = units[unit]
        for kind in ("line", "branch"):
            total[kind][0] += figures[kind][0]
            total[kind][1] += figures[kind][1]
        rows.append(f"| {unit} | {figures['line'][0]}/{figures['line'][1]} "
                    f"({percent(figures['line']):.1f}%) | {figures['branch'][0]}/"
                    f"{figures['branch'][1]} ({percent(figures['branch']):.1f}%) | "
                    f"{figures['excluded']} |")
    rows.append(f"| total | {total['line'][0]}/{total['line'][1]} "
                f"({percent(total['line']):.1f}%) | {total['branch'][0]}/{total['branch'][1]} "
                f"({percent(total['branch']):.1f}%) | "
                f"{sum(figures['excluded'] for figures in units.values())} |")

    cover_rows = ["| Cover bin | Hits | Waiver |", "|---|---|---|"]
    cover_holes = []
    for name in sorted(cover_bins):
        waiver = bin_waivers.get(name)
        if waiver is not None:
            waiver[1] += 1
        cover_rows.append(f"| {name} | {cover_bins[name]} | {waiver[0] if waiver else ''} |")
        if cover_bins[name] == 0 and waiver is None:
            cover_holes.append(name)
    missing_bins = [name for name, waiver in bin_waivers.items() if waiver[1] == 0]
    if not cover_bins:
        fail("no covergroup bin in the databases")

    report = os.path.join(report_dir, "coverage.md")
    with open(report, "w") as handle:
        handle.write(f"Databases merged: {len(databases)}\n\n")
        handle.write("\n".join(rows) + "\n\n" + "\n".join(cover_rows) + "\n\nHoles:\n")
        handle.write("\n".join(holes) + "\n")
    print("\n".join(rows))
    print()
    print("\n".join(cover_rows))
    print(f"\n{len(databases)} databases, {len(holes)} line and branch holes listed in {report}")

    failures = []
    if percent(total["line"]) < LINE_TARGET:
        failures.append(f"lines {percent(total['line']):.1f}% below {LINE_TARGET}%")
    if percent(total["branch"]) < BRANCH_TARGET:
        failures.append(f"branches {percent(total['branch']):.1f}% below {BRANCH_TARGET}%")
    if cover_holes:
        failures.append("cover bins not hit and not waived: " + ", ".join(cover_holes))
    if missing_bins:
        failures.append("waived cover bins missing from the databases: " + ", ".join(missing_bins))
    if failures:
        fail("; ".join(failures))
    print("COVERAGE PASSED")


if __name__ == "__main__":
    main()
