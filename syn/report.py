#!/usr/bin/env python3
import fnmatch
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
NUM_SLICES = 8
SLICE_PREFIX = r"^g_slice\[\d+\]\.u_slice/"

# Top module of each unit and the RTL files of its subtree
UNITS = {
    "lgn_dist": ["lgn_dist*"],
    "lgn_regs": ["lgn_regs*"],
    "lgn_ingress": ["lgn_ingress*"],
    "lgn_tag_pipe": ["lgn_tag_*", "lgn_repl*"],
    "lgn_repl": ["lgn_repl*"],
    "lgn_tracker": ["lgn_tracker*"],
    "lgn_data_array": ["lgn_data_*"],
    "lgn_line_buffer": ["lgn_line_buffer"],
    "lgn_axi_master": ["lgn_axi_master"],
    "lgn_slice_resp": ["lgn_slice_resp*"],
    "lgn_maint": ["lgn_maint"],
}

# Units that synthesis flattens into their parts, counted as the sum of the parts
UNIT_PARTS = {
    "lgn_slice_resp": ["lgn_slice_resp_ctrl", "lgn_slice_resp_queue"],
}


def fail(message):
    sys.exit(f"FAIL {message}")


def section(lines, title, path):
    """Lines from a '=== title ===' or '== title' line up to the next header."""
    for index, line in enumerate(lines):
        if line.strip("= ") == title:
            end = next((i for i in range(index + 1, len(lines)) if lines[i].startswith("==")),
                       len(lines))
            return lines[index + 1:end]
    fail(f"{path}: no section '{title}'")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


# SYNTHESIS
def stat(path):
    """Per-module cells and area with submodules, and the design's cell counts by type."""
    lines = section(read(path), "design hierarchy", path)
    modules, types, table = {}, {}, 0
    for line in lines:
        if not line.strip() or line.strip().startswith(("+", "|", "Chip area", "of which")) or \
                line.strip() == "Area for cell type \\lgn_slice is unknown!":
            table += not line.strip() and bool(modules)
            continue
        match = re.match(r"^\s+(\d+|-)\s+([\d.E+-]+|-) ( *)(\S.*)$", line)
        if not match:
            fail(f"{path}: cannot parse '{line}'")
        if table == 0:
            depth = len(match[3]) // 2 + bool(modules)
            modules[match[4]] = (int(match[1]), float(match[2]), depth)
        elif match[1] != "-":
            types[match[4]] = int(match[1])
    if not modules or "cells" not in types:
        fail(f"{path}: no module or cell table")

    # Yosys gives the root with its submodules but every other module alone.
    rows = list(modules.items())
    if rows[0][1][0] < sum(cells for _, (cells, _, _) in rows[1:]):
        fail(f"{path}: the root has fewer cells than its submodules")
    for index, (module, (cells, area, depth)) in enumerate(rows[1:], 1):
        for _, (below_cells, below_area, below_depth) in rows[index + 1:]:
            if below_depth <= depth:
                break
            cells, area = cells + below_cells, area + below_area
        modules[module] = (cells, area, depth)
    return modules, types


def base(module):
    """Source module of a kept instance, e.g. lgn_repl for lgn_repl$lgn_slice.u_tag_pipe.u_repl."""
    return module.split("$")[0]


def module_rows(modules, max_depth):
    """Rows down to max_depth, with sibling instances of one module summed into one row."""
    rows = []
    for module, (cells, area, depth) in modules.items():
        if depth > max_depth:
            continue
        if rows and depth > 0 and rows[-1][0] == (depth, base(module)):
            _, _, count, total_cells, total_area = rows[-1]
            rows[-1] = ((depth, base(module)), module, count + 1, total_cells + cells,
                        total_area + area)
        else:
            rows.append(((depth, base(module)), module, 1, cells, area))
    for (depth, name), module, count, cells, area in rows:
        label = f"{count} x {name}" if count > 1 else module.split(".")[-1] + f" ({name})"
        yield cells, area, "  " * depth + label


def rtl_lines(patterns):
    files = [path for pattern in patterns for path in (ROOT / "rtl").glob(f"{pattern}.sv")]
    if not files:
        fail(f"no RTL file matches {patterns}")
    return sum(1 for path in files for line in path.read_text().splitlines()
               if line.strip() and not line.strip().startswith("//"))


# TIMING
# Checks of a run by its delay, the data check and the reset check
RUN_CHECKS = {"max": ("setup", "recovery"), "min": ("hold", "removal")}
RUNS = ("slice", "top")


def paths_of(lines, title, path):
    """Failing or worst paths of a summary section, as (slack, startpoint, endpoint)."""
    paths = []
    for line in section(lines, title, path):
        if not line.strip() or line.startswith(("Startpoint", "---", "No paths found")):
            continue
        match = re.match(r"^(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?[\d.]+)$", line)
        if not match:
            fail(f"{path}: cannot parse '{line}'")
        paths.append((float(match[3]), match[1], match[2]))
    return paths


def timing(path):
    """Figures and paths of one run, the data checks and the reset checks apart."""
    lines = read(path)
    title = lines[0].strip("= ") if lines else ""
    match = re.match(r"^\S+ (max|min)$", title)
    if not match:
        fail(f"{path}: cannot parse '{lines[0] if lines else ''}'")
    data, reset = RUN_CHECKS[match[1]]
    names = {"slice instances": "slice instances",
             "unclocked register pins": "unclocked register pins",
             f"worst slack {match[1]}": "worst slack", f"tns {match[1]}": "tns",
             "failing endpoints": "failing endpoints",
             f"worst slack {reset}": "reset worst slack", f"tns {reset}": "reset tns",
             f"failing {reset}": "reset failing endpoints"}
    figures = {}
    for line in section(lines, title, path):
        if line == f"worst slack {reset} none":
            fail(f"{path}: no {reset} check, so the reset release is not timed")
        found = re.match(r"^([a-z ]+) (-?[\d.]+)$", line)
        if not found or found[1] not in names or names[found[1]] in figures:
            fail(f"{path}: cannot parse '{line}'")
        figures[names[found[1]]] = float(found[2])
    if len(figures) != len(names):
        fail(f"{path}: lacks {sorted(set(names.values()) - set(figures))}")
    paths = {name: paths_of(lines, name, path)
             for name in ("worst", "failing", "reset worst", "reset failing")}
    section(lines, "end", path)
    if not paths["worst"] or not paths["reset worst"]:
        fail(f"{path}: missing worst paths")
    if figures["unclocked register pins"]:
        fail(f"{path}: {figures['unclocked register pins']:.0f} register pins see no clock")
    for prefix, listed in (("", "failing"), ("reset ", "reset failing")):
        if figures[f"{prefix}failing endpoints"] != len(paths[listed]):
            fail(f"{path}: {len(paths[listed])} {listed} paths listed, "
                 f"{figures[f'{prefix}failing endpoints']:.0f} counted")
    return (data, reset), figures, paths


def known_issues():
    """One 'slice|top CHECK ENDPOINT_GLOB WORST_SLACK_PS reason' a line."""
    path = ROOT / "syn" / "known_issues.txt"
    checks = [check for pair in RUN_CHECKS.values() for check in pair]
    issues = []
    for line in read(path):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 4)
        if len(fields) < 5 or fields[0] not in RUNS or fields[1] not in checks or \
                not re.match(r"^-?[\d.]+$", fields[3]):
            fail(f"{path}: cannot parse '{line}'")
        issues.append((fields[0], fields[1], fields[2], float(fields[3])))
    return issues


def main():
    build = pathlib.Path(sys.argv[1])
    reports = build / "reports" / "asap7"
    slice_modules, slice_types = stat(reports / "lgn_slice" / "base" / "synth_stat.txt")
    top_modules, top_types = stat(reports / "lgn_llc_top" / "base" / "synth_stat.txt")
    issues = known_issues()

    # MODULES
    for title, modules in (("lgn_slice", slice_modules), ("lgn_llc without slices", top_modules)):
        print(f"== cells and area per module, {title} (submodules included)")
        print(f"{'cells':>9} {'area um2':>12}  instance (module)")
        for cells, area, label in module_rows(modules, 2):
            print(f"{cells:9d} {area:12.1f}  {label}")

    # MACROS
    slice_macros = sum(count for cell, count in slice_types.items() if cell.startswith("fake"))
    top_macros = sum(count for cell, count in top_types.items() if cell.startswith("fake"))
    print("== macros")
    print(f"{slice_macros} per slice, {top_macros} at the top, "
          f"{NUM_SLICES * slice_macros + top_macros} in lgn_llc")
    top_cells = top_types["cells"] - top_types.get("lgn_slice", 0)
    print(f"cells: {slice_types['cells']} per slice, {top_cells} at the top, "
          f"{NUM_SLICES * slice_types['cells'] + top_cells} in lgn_llc")

    # UNITS
    print("== units")
    print(f"{'RTL lines':>9} {'cells':>9}  unit")
    all_modules = {**slice_modules, **top_modules}
    for unit, files in UNITS.items():
        cells = [cells for module, (cells, _, _) in all_modules.items() if base(module) == unit]
        if not cells and unit in UNIT_PARTS:
            for part in UNIT_PARTS[unit]:
                part_cells = [cells for module, (cells, _, _) in all_modules.items()
                              if base(module) == part]
                if not part_cells:
                    fail(f"part {part} of unit {unit} not found in the module tables")
                cells += part_cells
            cells = [sum(cells)]
        if len(cells) != 1:
            fail(f"unit {unit} found {len(cells)} times in the module tables")
        print(f"{rtl_lines(files):9d} {cells[0]:9d}  {unit}")

    # TIMING
    # Both runs are printed, and the known issues of each part are checked against its
    # buffered run, for the data checks and the reset release alike.
    failures = []
    used = set()
    for part, delay, corner in (("slice", "max", "wc"), ("slice", "min", "bc"),
                                ("top", "max", "wc"), ("top", "min", "bc")):
        name = f"{part}_{'setup' if delay == 'max' else 'hold'}_{corner}"
        runs = {run: timing(build / "sta" / f"{name}{suffix}.rpt")
                for run, suffix in (("unbuffered", ""), ("buffered", "_buffered"))}
        expected = 0 if part == "slice" else NUM_SLICES
        for run, (checks, figures, _) in runs.items():
            if checks != RUN_CHECKS[delay]:
                fail(f"{name} {run}: a run of {checks[0]}, not {RUN_CHECKS[delay][0]}")
            if figures["slice instances"] != expected:
                fail(f"{name} {run}: {figures['slice instances']:.0f} slice instances, "
                     f"not {expected}")
        print(f"== {name}")
        data, reset = RUN_CHECKS[delay]
        for run, (_, figures, _) in runs.items():
            print(f"{run:>10}: worst slack {figures['worst slack']:.1f} ps, "
                  f"TNS {figures['tns']:.1f} ps, "
                  f"{figures['failing endpoints']:.0f} failing endpoints; "
                  f"{reset} {figures['reset worst slack']:.1f} ps, "
                  f"TNS {figures['reset tns']:.1f} ps, "
                  f"{figures['reset failing endpoints']:.0f} failing endpoints")
        _, _, paths = runs["buffered"]
        for listed in ("worst", "reset worst"):
            for slack, start, end in sorted(paths[listed])[:10]:
                print(f"{slack:9.1f}  {start} -> {end}")
        for check, listed in ((data, "failing"), (reset, "reset failing")):
            for slack, start, end in paths[listed]:
                endpoint = re.sub(SLICE_PREFIX, "", end)
                covering = [index for index, (run, kind, glob, worst) in enumerate(issues)
                            if run == part and kind == check and slack >= worst and
                            fnmatch.fnmatchcase(endpoint, glob)]
                used.update(covering)
                if not covering:
                    failures.append(f"{name} {check}: {slack:.1f} ps from {start} to {end}")

    for index, (run, kind, glob, worst) in enumerate(issues):
        if index not in used:
            print(f"note: known issue '{run} {kind} {glob} {worst}' covers no failing endpoint")
    for failure in failures:
        print(f"FAIL not a known issue, or worse than listed: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
