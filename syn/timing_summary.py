#!/usr/bin/env python3
"""Summary of a synthesis or layout run: cells, macros, worst setup and hold slack per
corner, the ten worst setup paths with their owning units. Exits 1 on a missing or
unparsable report, and with --signoff also on negative slack."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PIN_LINE = re.compile(r"^\s*(?:[\d.\-]+\s+)+[\^v]\s+(\S+)\s+\((\S+)\)\s*$")


def fail(message):
    print(f"timing summary: {message}", file=sys.stderr)
    sys.exit(1)


PORT_NOTE = re.compile(r"\((input|output|inout) port ")  # "(input port clocked by clk)"


def read_paths(report):
    """Paths of one report_checks file: start, end, slack (ps), logic levels."""
    if not report.exists():
        fail(f"missing report {report}")
    paths = []
    current = None
    lines = report.read_text().splitlines()
    for number, line in enumerate(lines):
        # a long name puts its "(... port ...)" note on the next line
        following = lines[number + 1] if number + 1 < len(lines) else ""
        note = line + (following if following.lstrip().startswith("(") else "")
        if line.startswith("Startpoint:"):
            current = {"start": line.split()[1], "end": None, "slack": None, "instances": [],
                       "start_port": bool(PORT_NOTE.search(note))}
        elif line.startswith("Endpoint:") and current:
            current["end"] = line.split()[1]
            current["end_port"] = bool(PORT_NOTE.search(note))
        elif current and "data arrival time" in line and "arrival" not in current:
            current["arrival"] = True
        elif current and "slack" in line and line.strip().endswith(")"):
            current["slack"] = float(line.split()[0])
            # one start and one end instance; the rest are logic levels
            current["levels"] = max(len(current["instances"]) - 2, 0)
            paths.append(current)
            current = None
        elif current and "arrival" not in current:
            match = PIN_LINE.match(line)
            if match:
                instance = match.group(1).rsplit("/", 1)[0]
                if instance not in current["instances"]:
                    current["instances"].append(instance)
    if not paths:
        # no timed path: the clock or the constraints did not apply; never a pass
        fail(f"no timed path in {report}")
    return paths


class Hierarchy:
    """Instance path prefix to module name, from the hierarchy-kept RTLIL module list."""

    def __init__(self, modules_file, rtl_root):
        self.prefixes = []
        tops = []  # modules without an instance path: the layout's top (and kept modules)
        if modules_file and Path(modules_file).exists():
            for line in Path(modules_file).read_text().splitlines():
                match = re.match(r"^module \\(pyl2_\w+)\$\w+\.(\S+)$", line.strip())
                if match:
                    self.prefixes.append((match.group(2), match.group(1)))
                top = re.match(r"^module \\(pyl2_\w+)$", line.strip())
                if top:
                    tops.append(top.group(1))
        self.top = tops[0] if len(tops) == 1 else "pyl2_top"
        self.prefixes.sort(key=lambda item: -len(item[0]))
        self.unit_dir = {}
        for source in Path(rtl_root).glob("*/*.sv"):
            self.unit_dir[source.stem] = source.parent.name

    def owner(self, pin, is_port):
        """Deepest module of a pin and the first enclosing unit outside rtl/common."""
        if is_port:
            return "port"
        name = pin.replace("\\", "").replace("/", ".")  # OpenROAD joins kept hierarchy with /
        chain = [(prefix, module) for prefix, module in self.prefixes
                 if name.startswith(prefix + ".") or name.startswith(prefix + "/")]
        if not chain:
            folder = self.unit_dir.get(self.top)
            return f"{self.top} ({'rtl/' + folder if folder else 'syn'})"
        deepest = chain[0][1]
        unit = next((module for _, module in chain
                     if self.unit_dir.get(module, "common") != "common"), deepest)
        text = f"{unit} (rtl/{self.unit_dir.get(unit, '?')})"
        if deepest != unit:
            text += f" in {deepest}"
        return text


def format_path(path, hierarchy):
    start_owner = hierarchy.owner(path["start"], path["start_port"])
    end_owner = hierarchy.owner(path["end"], path.get("end_port", False))
    owners = end_owner if start_owner == end_owner else f"{start_owner} -> {end_owner}"
    return (f"  {path['slack']:8.1f} {path['levels']:3d}  {path['start']} -> {path['end']}"
            f"  [{owners}]")


def read_stat(stat_file):
    if not stat_file.exists():
        fail(f"missing {stat_file}")
    text = stat_file.read_text()
    if "=== design hierarchy ===" in text:
        text = text.split("=== design hierarchy ===")[-1]  # totals over kept submodules
    cells = None
    for pattern in (r"Number of cells:\s+(\d+)", r"^\s*(\d+)\s+(?:[\d.E+]+\s+)?cells\s*$"):
        found = re.findall(pattern, text, re.MULTILINE)
        if found:
            cells = int(found[-1])
            break
    if cells is None:
        fail(f"no cell count in {stat_file}")
    macros = {}
    macro_line = r"^\s*(\d+)\s+(?:[\d.E+]+\s+)?(fake(?:ram|regfile)\w*)\s*$"
    for count, name in re.findall(macro_line, text, re.MULTILINE):
        macros[name] = macros.get(name, 0) + int(count)
    for name, count in re.findall(r"^\s*(fake(?:ram|regfile)\w*)\s+(\d+)\s*$", text, re.MULTILINE):
        macros[name] = macros.get(name, 0) + int(count)
    area = re.findall(r"Chip area for (?:top )?module '\\?\w+':\s+([\d.]+)", text)
    return cells, macros, (float(area[-1]) if area else None)


MODULE_HEADER = re.compile(r"^=== (.+?) ===$")
LOCAL_CELLS = re.compile(r"^\s*(\d+)\s+([\d.E+\-]+)\s+cells$")
SUBMODULE_LINE = re.compile(r"^\s*(\d+)\s+\S+\s{3}(\S+)$")
MODULE_AREA = re.compile(r"^\s*Chip area for module '.+': ([\d.]+)$")  # full precision


def read_units(stat_file):
    """Cells and area per kept module of a hierarchical stat report, submodules included:
    {unit: (instances, cells, area)}, the unit being the RTL name before '$'."""
    sections = {}
    name = None
    in_submodules = False
    for line in stat_file.read_text().splitlines():
        header = MODULE_HEADER.match(line)
        if header:
            name = None if header.group(1) == "design hierarchy" else header.group(1)
            if name:
                sections[name] = {"cells": None, "area": None, "children": []}
            in_submodules = False
            continue
        if name is None:
            continue
        found = LOCAL_CELLS.match(line)
        if MODULE_AREA.match(line):
            sections[name]["area"] = float(MODULE_AREA.match(line).group(1))
        elif found:
            sections[name]["cells"] = int(found.group(1))
            if sections[name]["area"] is None:
                sections[name]["area"] = 0.0 if found.group(2) == "-" else float(found.group(2))
        elif line.strip().endswith("submodules"):
            in_submodules = True
        elif in_submodules and SUBMODULE_LINE.match(line):
            count, child = SUBMODULE_LINE.match(line).groups()
            sections[name]["children"].append((child, int(count)))
        elif not line.strip():
            in_submodules = False
    if len(sections) < 2:
        return {}
    for module, section in sections.items():
        if section["cells"] is None:
            fail(f"no cell count for module {module} in {stat_file}")
        for child, _ in section["children"]:
            if child not in sections:
                fail(f"submodule {child} of {module} has no section in {stat_file}")
    children = {child for section in sections.values() for child, _ in section["children"]}
    tops = [module for module in sections if module not in children]
    if len(tops) != 1:
        fail(f"no single top module in {stat_file}: {tops}")

    totals = {}

    def total(module):
        if module not in totals:
            section = sections[module]
            cells, area = section["cells"], section["area"]
            for child, count in section["children"]:
                child_cells, child_area = total(child)
                cells += count * child_cells
                area += count * child_area
            totals[module] = (cells, area)
        return totals[module]

    instances = {tops[0]: 1}
    pending = [tops[0]]
    while pending:
        module = pending.pop()
        for child, count in sections[module]["children"]:
            if child not in instances:
                pending.append(child)
            instances[child] = instances.get(child, 0) + count * instances[module]
    units = {}
    for module in sections:
        if module == tops[0]:
            continue
        unit = module.lstrip("\\").split("$", 1)[0]
        cells, area = total(module)
        previous = units.get(unit, (0, 0, 0.0))
        units[unit] = (previous[0] + instances[module], cells, area)
    top_cells, top_area = total(tops[0])
    units[tops[0].lstrip("\\").split("$", 1)[0] + " (whole)"] = (1, top_cells, top_area)
    return units


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="folder with the reports")
    parser.add_argument("--stage", required=True, choices=("netlist", "route"))
    parser.add_argument("--stat", help="Yosys stat report")
    parser.add_argument("--modules", help="module list of the hierarchy-kept RTLIL")
    parser.add_argument("--rtl", required=True, help="rtl folder")
    parser.add_argument("--route-log", help="detailed-route log (layout only)")
    parser.add_argument("--signoff", action="store_true",
                        help="fail on negative slack, unrouted nets or router DRC violations")
    args = parser.parse_args()

    folder = Path(args.dir)
    hierarchy = Hierarchy(args.modules, args.rtl)
    lines = [f"Pyay-L2 timing summary ({args.stage}), clock 3100 ps, slack in ps"]
    if args.stat:
        cells, macros, area = read_stat(Path(args.stat))
        lines.append(f"cells: {cells} (macros included)")
        lines.append(f"macros: {sum(macros.values())} "
                     + ", ".join(f"{n} x{c}" for n, c in sorted(macros.items())))
        if area is not None:
            lines.append(f"cell area: {area:.1f} um^2")
        units = read_units(Path(args.stat))
        if units:
            lines.append("cells and area per unit (one instance, its submodules and macros "
                         "included; instances):")
            for unit, (count, unit_cells, unit_area) in units.items():
                lines.append(f"  {unit:24s} {unit_cells:9d} {unit_area:12.1f} um^2  x{count}")

    worst = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            paths = read_paths(folder / f"{args.stage}_{check}_{corner}.rpt")
            worst[(check, corner)] = paths[0]["slack"]
            if check == "setup" and corner == "WC":
                worst_paths = paths
    for check in ("setup", "hold"):
        lines.append(f"worst {check} slack: " + ", ".join(
            f"{corner} {worst[(check, corner)]}" for corner in CORNERS))

    lines.append("ten worst setup paths at WC (slack, levels, start -> end, owning units):")
    for path in worst_paths[:10]:
        lines.append(format_path(path, hierarchy))

    problems = []
    if args.route_log:
        log = Path(args.route_log)
        if not log.exists():
            fail(f"missing {log}")
        violations = re.findall(r"Number of violations = (\d+)", log.read_text())
        if not violations:
            fail(f"no violation count in {log}")
        unrouted_file = folder / "route_unrouted.txt"
        if not unrouted_file.exists():
            fail(f"missing {unrouted_file}")
        unrouted = int(unrouted_file.read_text().split()[1])
        lines.append(f"router DRC violations: {violations[-1]}, unrouted nets: {unrouted}")
        if int(violations[-1]):
            problems.append(f"{violations[-1]} router DRC violations")
        if unrouted:
            problems.append(f"{unrouted} unrouted nets")

    internal = read_paths(folder / f"{args.stage}_setup_internal_WC.rpt")
    lines.append("five worst register-to-register setup paths at WC:")
    for path in internal[:5]:
        lines.append(format_path(path, hierarchy))
    for corner in CORNERS:
        internal_hold = read_paths(folder / f"{args.stage}_hold_internal_{corner}.rpt")
        lines.append(f"five worst register-to-register hold paths at {corner}:")
        for path in internal_hold[:5]:
            lines.append(format_path(path, hierarchy))

    summary = "\n".join(lines) + "\n"
    (folder / f"{args.stage}_summary.txt").write_text(summary)
    print(summary, end="")

    if args.signoff:
        negative = [f"{check} {corner}" for (check, corner), slack in worst.items()
                    if slack < 0]
        if negative:
            problems.append("negative slack: " + ", ".join(negative))
        if problems:
            fail("; ".join(problems))


if __name__ == "__main__":
    main()
