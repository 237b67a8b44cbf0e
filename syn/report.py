#!/usr/bin/env python3
"""Print the synthesis and timing figures of make synth, and fail on a missing or bad report.

usage: syn/report.py SYN_BUILD_DIR
"""
import fnmatch
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
NUM_SLICES = 8

# Units, their RTL files and the instance that holds each (module name before the "$")
UNITS = [
    ("distributor", ["lgn_dist.sv", "lgn_dist_rsp.sv"], "top", "lgn_dist"),
    ("registers", ["lgn_regs.sv", "lgn_regs_err.sv"], "top", "lgn_regs"),
    ("ingress", ["lgn_ingress.sv", "lgn_ingress_credit.sv"], "slice", "lgn_ingress"),
    ("tag pipeline", ["lgn_tag_pipe.sv", "lgn_tag_issue.sv", "lgn_tag_check.sv"], "slice",
     "lgn_tag_pipe"),
    ("replacement", ["lgn_repl.sv", "lgn_repl_part.sv", "lgn_repl_victim.sv"], "slice",
     "lgn_repl"),
    ("trackers with CAM", ["lgn_tracker.sv", "lgn_tracker_age.sv", "lgn_tracker_cam.sv",
                           "lgn_tracker_entry.sv", "lgn_tracker_slot.sv"], "slice",
     "lgn_tracker"),
    ("tracker CAM", ["lgn_tracker_cam.sv"], "slice", "lgn_tracker_cam"),
    ("data array", ["lgn_data_array.sv", "lgn_data_bank.sv"], "slice", "lgn_data_array"),
    ("line buffer", ["lgn_line_buffer.sv"], "slice", "lgn_line_buffer"),
    ("AXI master", ["lgn_axi_master.sv"], "slice", "lgn_axi_master"),
    ("slice response", ["lgn_slice_resp.sv"], "slice", "lgn_slice_resp"),
    ("maintenance", ["lgn_maint.sv"], "slice", "lgn_maint"),
]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


# SYNTHESIS STATISTICS
def parse_stat(path):
    """Return {module: (cells, area, depth)} including submodules, in tree order, and
    {cell type: (count, area)} of the whole design, from a Yosys stat report. The
    hierarchy table gives the tree and the module sections give the local figures."""
    lines = read(path)
    number = r"[\d.]+(?:E[+-]\d+)?"
    local_area = {}
    local_cells = {}
    module = None
    for line in lines:
        match = re.match(r"^=== (.+) ===$", line)
        if match:
            module = match.group(1)
            continue
        match = re.match(rf"^\s+(\d+)\s+{number} cells$", line)
        if match and module and module != "design hierarchy":
            local_cells[module] = int(match.group(1))
        match = re.match(r"^\s+Chip area for module '\\(.+)': ([\d.]+)$", line)
        if match:
            local_area[match.group(1)] = float(match.group(2))
    try:
        start = lines.index("=== design hierarchy ===")
    except ValueError:
        raise ReportError(f"{path}: no design hierarchy section")
    index = start + 1
    while index < len(lines) and not re.match(rf"^\s+\d+\s+{number} \S", lines[index]):
        index += 1
    tree = []
    while index < len(lines) and lines[index].strip():
        match = re.match(rf"^\s+(\d+)\s+{number} ( *)(\S+)$", lines[index])
        if not match:
            raise ReportError(f"{path}: cannot parse module line '{lines[index]}'")
        module = match.group(3)
        if module not in local_area or module not in local_cells:
            raise ReportError(f"{path}: no local cell count or area for module {module}")
        # the root and its children share the first column
        depth = 0 if not tree else len(match.group(2)) // 2 + 1
        tree.append((module, local_cells[module], depth))
        index += 1
    if not tree:
        raise ReportError(f"{path}: empty module table")
    modules = {}
    for position, (module, cells, depth) in enumerate(tree):
        area = local_area[module]
        for below, below_cells, below_depth in tree[position + 1:]:
            if below_depth <= depth:
                break
            area += local_area[below]
            cells += below_cells
        modules[module] = (cells, area, depth)
    types = {}
    in_cells = False
    for line in lines[index:]:
        if re.match(rf"^\s+\d+\s+{number} cells$", line):
            in_cells = True
            continue
        if in_cells:
            match = re.match(rf"^\s+(\d+)\s+({number}|-)\s+(\S+)$", line)
            if not match:
                break
            area = 0.0 if match.group(2) == "-" else float(match.group(2))
            types[match.group(3)] = (int(match.group(1)), area)
    if not types:
        raise ReportError(f"{path}: no cell type table")
    return modules, types


def short_name(module):
    base, _, path = module.partition("$")
    return (path or base), base


def group_modules(modules, max_depth=2):
    """Rows down to max_depth, with sibling instances of one module merged."""
    rows = []
    parents = []
    for module, (cells, area, depth) in modules.items():
        parents = parents[:depth] + [module]
        if depth > max_depth:
            continue
        path, base = short_name(module)
        parent = parents[depth - 1] if depth > 0 else None
        if rows and rows[-1][0] == (parent, base) and depth > 0:
            key, _, _, count, total_cells, total_area = rows[-1]
            rows[-1] = (key, path, depth, count + 1, total_cells + cells, total_area + area)
        else:
            rows.append(((parent, base), path, depth, 1, cells, area))
    return [(path, key[1], depth, count, cells, area)
            for key, path, depth, count, cells, area in rows]


def count_lines(name):
    path = ROOT / "rtl" / name
    if not path.is_file():
        raise ReportError(f"missing RTL file {path}")
    count = 0
    for line in path.read_text().splitlines():
        text = line.strip()
        if text and not text.startswith("//"):
            count += 1
    return count


# TIMING
def parse_sta(path):
    """Return (worst slack, total negative slack, [(slack, start, end)]) of one corner."""
    lines = read(path)
    if not lines or not re.match(r"^== \S+ corner \S+ (max|min)$", lines[0]):
        raise ReportError(f"{path}: no corner header")
    worst = None
    tns = None
    paths = []
    section = None
    for line in lines[1:]:
        if line.startswith("== "):
            section = line[3:]
            continue
        if section is None:
            match = re.match(r"^worst slack (max|min) (-?[\d.]+|INF)$", line)
            if match:
                worst = float("inf") if match.group(2) == "INF" else float(match.group(2))
                continue
            match = re.match(r"^tns (max|min) (-?[\d.]+)$", line)
            if match:
                tns = float(match.group(2))
                continue
            if line.strip():
                raise ReportError(f"{path}: cannot parse '{line}'")
        elif section == "endpoints":
            if not line.strip() or line.startswith("Startpoint") or set(line) == {"-"}:
                continue
            match = re.match(r"^(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?[\d.]+)$", line)
            if not match:
                raise ReportError(f"{path}: cannot parse path line '{line}'")
            paths.append((float(match.group(3)), match.group(1), match.group(2)))
    if worst is None or tns is None:
        raise ReportError(f"{path}: missing worst slack or total negative slack")
    if section != "end":
        raise ReportError(f"{path}: report is cut short")
    if not paths:
        raise ReportError(f"{path}: no timing paths")
    return worst, tns, paths


def collapse(paths):
    """Merge the copies of one path in the eight slices, keeping the worst slack."""
    merged = {}
    for slack, start, end in paths:
        key = (re.sub(r"g_slice\[\d\]", "g_slice[*]", start),
               re.sub(r"g_slice\[\d\]", "g_slice[*]", end))
        if key not in merged:
            merged[key] = [slack, 0]
        merged[key][0] = min(merged[key][0], slack)
        merged[key][1] += 1
    rows = [(slack, start, end, copies) for (start, end), (slack, copies) in merged.items()]
    return sorted(rows)


def read_known():
    """Known timing issues, one 'setup|hold ENDPOINT_GLOB reason' a line."""
    path = ROOT / "syn" / "known_issues.txt"
    known = []
    for line in read(path):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or fields[0] not in ("setup", "hold"):
            raise ReportError(f"{path}: cannot parse '{line}'")
        known.append((fields[0], fields[1], fields[2]))
    return known


def check_negative(check, worst, tns, paths, known):
    """Return the problems of one check: violating endpoints not listed as known."""
    problems = []
    listed = [glob for kind, glob, _ in known if kind == check]
    violating = [row for row in paths if row[0] < 0]
    for slack, start, end in violating:
        if not any(fnmatch.fnmatchcase(end, glob) for glob in listed):
            problems.append(f"{check} slack {slack:.1f} ps from {start} to {end} is not a known issue")
    if (worst < 0 or tns < 0) and len(violating) == len(paths):
        if not any(glob == "*" for glob in listed):
            problems.append(f"{check}: every reported endpoint fails, so the list is incomplete")
    return problems


def main():
    if len(sys.argv) != 2:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    build = pathlib.Path(sys.argv[1])
    reports = build / "reports" / "asap7"
    problems = []
    try:
        slice_modules, slice_types = parse_stat(reports / "lgn_slice" / "base" / "synth_stat.txt")
        top_modules, top_types = parse_stat(reports / "lgn_llc_top" / "base" / "synth_stat.txt")
        timing = [
            ("setup of one slice, slow corner (WC)", "setup", parse_sta(build / "sta" / "slice_setup_wc.rpt")),
            ("hold of one slice, fast corner (BC)", "hold", parse_sta(build / "sta" / "slice_hold_bc.rpt")),
            ("setup of the top level with eight slice models, slow corner (WC)", "setup",
             parse_sta(build / "sta" / "top_setup_wc.rpt")),
            ("hold of the top level with eight slice models, fast corner (BC)", "hold",
             parse_sta(build / "sta" / "top_hold_bc.rpt")),
        ]
        known = read_known()

        # MODULES
        for title, modules in (("one slice", slice_modules),
                               ("top level, slices excluded", top_modules)):
            print(f"== cells and area per module, {title} (submodules included, "
                  "instances of one module under one parent summed)")
            print(f"{'cells':>9} {'area um2':>12}  module")
            for path, base, depth, count, cells, area in group_modules(modules):
                label = f"{count} x {base}" if count > 1 else f"{path} ({base})"
                print(f"{cells:9d} {area:12.1f}  {'  ' * depth}{label}")

        # MACROS
        print("== macros")
        macro_total = 0
        macro_area = 0.0
        for cell, (count, area) in sorted(slice_types.items()):
            if cell.startswith("fake"):
                print(f"{count:6d} per slice, {count * NUM_SLICES:6d} in all  {cell}")
                macro_total += count * NUM_SLICES
                macro_area += area * NUM_SLICES
        for cell, (count, area) in sorted(top_types.items()):
            if cell.startswith("fake"):
                print(f"{count:6d} at the top level  {cell}")
                macro_total += count
                macro_area += area
        print(f"{macro_total:6d} macros, {macro_area:.3g} um2")

        # TOTALS
        slice_top = [m for m in slice_modules if short_name(m)[1] == "lgn_slice"]
        llc_top = [m for m in top_modules if short_name(m)[1] == "lgn_llc"]
        if len(slice_top) != 1 or len(llc_top) != 1:
            raise ReportError("cannot find the lgn_slice and lgn_llc rows")
        slice_cells, slice_area, _ = slice_modules[slice_top[0]]
        top_cells, top_area, _ = top_modules[llc_top[0]]
        print("== totals (cells include macros)")
        print(f"one slice: {slice_cells} cells, {slice_area:.1f} um2")
        print(f"top level without slices: {top_cells} cells, {top_area:.1f} um2")
        print(f"lgn_llc: {top_cells + NUM_SLICES * slice_cells} cells, "
              f"{top_area + NUM_SLICES * slice_area:.1f} um2")

        # UNITS
        print("== units (cells per instance, RTL lines without blank and comment lines)")
        for unit, files, side, base in UNITS:
            modules = top_modules if side == "top" else slice_modules
            rows = [cells for module, (cells, _, _) in modules.items()
                    if short_name(module)[1] == base]
            lines = sum(count_lines(name) for name in files)
            if len(rows) != 1:
                cells = "kept in its parent"
            else:
                cells = f"{rows[0]} cells"
            print(f"{unit}: {lines} lines, {cells}")

        # TIMING
        for name, check, (worst, tns, paths) in timing:
            print(f"== {name}")
            print(f"worst slack {worst:.1f} ps, total negative slack {tns:.1f} ps")
            rows = collapse(paths)
            print(f"ten worst of {len(paths)} reported endpoints (copies in the eight slices merged):")
            for slack, start, end, copies in rows[:10]:
                print(f"{slack:9.1f}  {start} -> {end}" + (f"  (x{copies})" if copies > 1 else ""))
            failing = {}
            for slack, _, end in paths:
                if slack < 0:
                    unit = re.sub(r"g_slice\[\d\]", "g_slice[*]", end.split("/")[0])
                    count, unit_worst = failing.get(unit, (0, 0.0))
                    failing[unit] = (count + 1, min(unit_worst, slack))
            for unit, (count, unit_worst) in sorted(failing.items(), key=lambda item: item[1][1]):
                print(f"failing endpoints in {unit}: {count}, worst {unit_worst:.1f} ps")
            problems += check_negative(check, worst, tns, paths, known)
        for kind, glob, reason in known:
            print(f"known {kind} issue {glob}: {reason}")
    except ReportError as error:
        print(f"FAIL {error}")
        return 1
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
