#!/usr/bin/env python3
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
LAYOUT = ("cells", "macros", "cell area", "macro area", "die area", "core area", "utilization",
          "nets", "routed nets")
TIMING = ("worst slack max", "tns max", "worst slack min", "tns min")
RESET = ("worst slack recovery", "failing recovery", "worst slack removal", "failing removal")


def fail(message):
    sys.exit(f"FAIL {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


def figures(path, lines, title, names):
    """Lines 'name value' under '== title' up to the next header, every name exactly once."""
    if f"== {title}" not in lines:
        fail(f"{path}: no section '{title}'")
    start = lines.index(f"== {title}") + 1
    values = {}
    for line in lines[start:]:
        if line.startswith("=="):
            break
        match = re.match(r"^([a-z ]+) (-?[\d.]+)$", line)
        if not match or match[1] not in names or match[1] in values:
            fail(f"{path}: cannot parse '{line}'")
        values[match[1]] = float(match[2])
    if set(values) != set(names):
        fail(f"{path}: section '{title}' lacks {sorted(set(names) - set(values))}")
    return values


def parameters(path, lines):
    """Lines 'NAME value' under '== parameters', the unit's parameters as synthesized."""
    if "== parameters" not in lines:
        fail(f"{path}: no section 'parameters'")
    values = {}
    for line in lines[lines.index("== parameters") + 1:]:
        if line.startswith("=="):
            break
        match = re.match(r"^([A-Z_]+) (\d+)$", line)
        if not match or match[1] in values:
            fail(f"{path}: cannot parse '{line}'")
        values[match[1]] = match[2]
    return " ".join(f"{name}={value}" for name, value in values.items()) or "defaults"


def drc_count(path):
    """Violations in the detailed router's DRC report. The router leaves it empty when clean."""
    count = 0
    for line in read(path):
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith(("\t", " ", "  ")):
            fail(f"{path}: cannot parse '{line}'")
    return count


def main():
    build = pathlib.Path(sys.argv[1])
    print(f"{'unit':16} {'cells':>7} {'macros':>6} {'die um2':>9} {'util %':>6} "
          f"{'unrouted':>8} {'DRC':>5}" + "".join(f" {c + ' setup':>9} {c + ' hold':>8}"
                                                  for c in CORNERS))
    failures = []
    for unit in sys.argv[2:]:
        reports = build / "reports" / "asap7" / unit / "base"
        if not any((reports / f"signoff_{corner}.txt").exists() for corner in CORNERS):
            print(f"{unit:16} not run")
            failures.append(f"{unit}: no signoff report")
            continue
        timing = {}
        for corner in CORNERS:
            path = reports / f"signoff_{corner}.txt"
            lines = read(path)
            layout = figures(path, lines, f"layout {unit}", LAYOUT)
            size = parameters(path, lines)
            timing[corner] = figures(path, lines, f"timing {corner}", TIMING)
            timing[corner].update(figures(path, lines, f"reset {corner}", RESET))
            if "== end" not in lines:
                fail(f"{path}: no section 'end'")
            for line in lines[lines.index("== end") + 1:]:
                if line.strip():
                    fail(f"{path}: cannot parse '{line}'")
        drc = drc_count(reports / "5_route_drc.rpt")
        unrouted = layout["nets"] - layout["routed nets"]
        print(f"{unit:16} {layout['cells']:7.0f} {layout['macros']:6.0f} "
              f"{layout['die area']:9.1f} {layout['utilization']:6.1f} {unrouted:8.0f} "
              f"{drc:5d}" + "".join(f" {timing[c]['worst slack max']:9.1f}"
                                    f" {timing[c]['worst slack min']:8.1f}" for c in CORNERS))
        print(f"  parameters: {size}")
        for corner in CORNERS:
            print(f"  {corner}: setup TNS {timing[corner]['tns max']:.1f} ps, "
                  f"hold TNS {timing[corner]['tns min']:.1f} ps, "
                  f"recovery {timing[corner]['worst slack recovery']:.1f} ps "
                  f"({timing[corner]['failing recovery']:.0f} failing), "
                  f"removal {timing[corner]['worst slack removal']:.1f} ps "
                  f"({timing[corner]['failing removal']:.0f} failing)")
        if unrouted or drc:
            failures.append(f"{unit}: {unrouted:.0f} unrouted nets, {drc} DRC violations")
        for corner in CORNERS:
            for check, name in (("setup", "worst slack max"), ("hold", "worst slack min"),
                                ("recovery", "worst slack recovery"),
                                ("removal", "worst slack removal")):
                if timing[corner][name] < 0:
                    failures.append(f"{unit}: {check} {timing[corner][name]:.1f} ps at {corner}")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
