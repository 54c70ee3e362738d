#!/usr/bin/env python3
"""Synthesis summary from the gatesyn log and reports."""

import argparse
import pathlib
import re
import sys

from report_parse import NUMBER, ReportError, read_lines, strip_stamp, unparsed
from report_parse import parse_results as parse_netlist_results


# Whole-design results, with at least one timed path
def parse_results(path):
    results = parse_netlist_results(path)
    if results["worst_slack"] == "none":
        raise ReportError(f"{path}: no path is timed")
    return results


# Cells and area of every module
def parse_cells(path):
    header = re.compile(r"^=== (.+) ===$")
    total = re.compile(rf"^\s+([0-9]+)\s+({NUMBER}) cells$")
    ignored = [
        re.compile(r"^\s+[0-9]+\s+- (ports|port bits|submodules)$"),
        re.compile(r"^\s+[0-9]+\s+-\s+\S+$"),
        re.compile(rf"^\s+[0-9]+\s+{NUMBER}\s+\S+$"),
        re.compile(rf"^\s+Chip area for (top )?module '.+': {NUMBER}$"),
        re.compile(rf"^\s+of which used for sequential elements: {NUMBER} \({NUMBER}%\)$"),
    ]
    modules = {}
    current = None
    for line in read_lines(path):
        if not line.strip():
            continue
        match = header.match(line)
        if match:
            current = match.group(1)
            continue
        match = total.match(line)
        if match and current is not None:
            modules[current] = (int(match.group(1)), float(match.group(2)))
            continue
        if current is None or not any(pattern.match(line) for pattern in ignored):
            unparsed(path, line)
    if "design hierarchy" not in modules:
        raise ReportError(f"{path}: no design total")
    return modules


def module_figures(path, modules, module):
    variants = [name for name in modules
                if name == module or re.fullmatch(rf"{re.escape(module)}(\$\S+|__\S+)", name)]
    if len(variants) != 1:
        raise ReportError(f"{path}: expected one entry for module {module}, found {len(variants)}")
    return modules[variants[0]]


# Inferred memories
def parse_memories(path, limit):
    line_form = re.compile(r"^(\S+) (\S+): ([0-9]+) x ([0-9]+) = ([0-9]+) bits, .+$")
    memories = []
    for line in strip_stamp(path, read_lines(path)):
        if not line.strip():
            continue
        match = line_form.match(line)
        if not match:
            unparsed(path, line)
        module, name, depth, width, bits = match.groups()
        if int(depth) * int(width) != int(bits):
            unparsed(path, line)
        memories.append((module, name, int(bits)))
    over = [memory for memory in memories if memory[2] > limit]
    return memories, over


# Worst paths, one line each
def parse_paths(path):
    line_form = re.compile(rf"^Endpoint (\S+), slack ({NUMBER}), from (\S+)$")
    paths = []
    for line in read_lines(path):
        if not line.strip():
            continue
        match = line_form.match(line)
        if not match:
            unparsed(path, line)
        end, slack, start = match.groups()
        paths.append((float(slack), start, end))
    if not paths:
        raise ReportError(f"{path}: no timed path")
    return paths


def register_name(pin):
    name = re.sub(r"/(CLK|D|QN?)$", "", pin)
    return re.sub(r"\$_[A-Z0-9_]+_$", "", name)


# Clock result of the layout estimate and warnings of the log
def parse_log(path):
    estimate = re.compile(
        r"^Note: \[FLOW-040\] .*the clock of ([0-9.]+) ps is "
        r"(met with ([0-9.]+) ps to spare|missed by ([0-9.]+) ps)")
    log = {"estimate": None, "relaxed": False, "errors": [], "warnings": []}
    for line in read_lines(path):
        match = estimate.match(line)
        if match:
            spare = match.group(3)
            log["estimate"] = float(spare) if spare is not None else -float(match.group(4))
            log["period"] = float(match.group(1))
        elif line.startswith("Note: [FLOW-042]"):
            log["relaxed"] = True
        elif line.startswith("ERROR") or "[SDC-002]" in line:
            log["errors"].append(line)
        elif line.startswith("Warning"):
            log["warnings"].append(line)
    if log["estimate"] is None:
        raise ReportError(f"{path}: no FLOW-040 result line")
    return log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, type=pathlib.Path)
    parser.add_argument("--units", required=True)
    parser.add_argument("--memory-limit", required=True, type=int)
    parser.add_argument("--summary", required=True, type=pathlib.Path)
    args = parser.parse_args()
    reports = args.build / "reports"
    units = [tuple(pair.split(":")) for pair in args.units.split()]
    failures = []

    try:
        log = parse_log(args.build / "synth.log")
        results = parse_results(reports / "results.rpt")
        modules = parse_cells(reports / "cells.rpt")
        memories, over = parse_memories(reports / "memories.rpt", args.memory_limit)

        # Registers per unit, as the script grouped them
        registers = {}
        for line in read_lines(reports / "units.txt"):
            fields = line.split()
            if len(fields) != 3 or not fields[2].isdigit():
                unparsed(reports / "units.txt", line)
            registers[fields[0]] = int(fields[2])

        rows = []
        for instance, module in units:
            if instance not in registers:
                raise ReportError(f"unit {instance} has no entry in units.txt")
            cells, area = module_figures(reports / "cells.rpt", modules, module)
            paths = []
            internal = []
            if registers[instance]:
                paths = parse_paths(reports / "paths" / f"{instance}.rpt")
                internal = parse_paths(reports / "paths" / f"{instance}.internal.rpt")
            rows.append((instance, module, cells, registers[instance], area, paths, internal))
        extra = [name for name in registers if name not in dict(units)]
        for name in extra:
            if name != "top":
                raise ReportError(f"units.txt names {name}, which the unit list lacks")
            paths = parse_paths(reports / "paths" / "top.rpt")
            rows.append(("top", "", None, registers[name], None, paths, []))
        output_paths = parse_paths(reports / "paths" / "outputs.rpt")
    except ReportError as error:
        print(f"synth: FAILED, {error}")
        return 1

    # Checks
    failures += [f"log: {line}" for line in log["errors"]]
    if log["relaxed"]:
        failures.append("the clock is out of reach and was relaxed (FLOW-042)")
    if log["estimate"] < 0:
        failures.append(f"layout estimate misses the clock by {-log['estimate']:.0f} ps")
    for memory in over:
        failures.append(f"memory {memory[0]}.{memory[1]} holds {memory[2]} bits, "
                        f"over {args.memory_limit}")
    failing_paths = []
    for instance, _, _, _, _, paths, _ in rows:
        failing_paths += [(instance,) + path for path in paths if path[0] < 0]
    failing_paths += [("outputs",) + path for path in output_paths if path[0] < 0]
    for instance, slack, start, end in failing_paths:
        failures.append(f"{instance}: {register_name(start)} -> {register_name(end)} "
                        f"slack {slack:.1f} ps")

    # Summary table
    top_cells, top_area = modules["design hierarchy"]
    lines = []
    lines.append(f"{'unit':<8} {'module':<10} {'cells':>7} {'regs':>6} {'area um2':>10} "
                 f"{'slack ps':>9} {'reg-reg':>9}  worst path")
    for instance, module, cells, regs, area, paths, internal in rows:
        cells_text = f"{cells:>7}" if cells is not None else f"{'':>7}"
        area_text = f"{area:>10.3f}" if area is not None else f"{'':>10}"
        internal_text = f"{internal[0][0]:>9.1f}" if internal else f"{'-':>9}"
        if paths:
            slack, start, end = paths[0]
            slack_text = f"{slack:>9.1f}"
            path_text = f"{register_name(start)} -> {register_name(end)}"
        else:
            slack_text = f"{'-':>9}"
            path_text = "no register"
        lines.append(f"{instance:<8} {module:<10} {cells_text} {regs:>6} {area_text} "
                     f"{slack_text} {internal_text}  {path_text}")
    slack, start, end = output_paths[0]
    lines.append(f"{'outputs':<8} {'':<10} {'':>7} {'':>6} {'':>10} {slack:>9.1f} {'':>9}  "
                 f"{register_name(start)} -> {end}")
    lines.append(f"{'total':<8} {'':<10} {top_cells:>7} {results['registers']:>6} "
                 f"{top_area:>10.3f} {float(results['worst_slack']):>9.1f}")
    lines.append("")
    lines.append(f"clock {log['period']:.0f} ps, layout estimate "
                 + (f"met with {log['estimate']:.0f} ps to spare" if log["estimate"] >= 0
                    else f"missed by {-log['estimate']:.0f} ps"))
    lines.append(f"memories: {len(memories)} inferred, "
                 f"largest {max([m[2] for m in memories], default=0)} bits, "
                 f"limit {args.memory_limit}")
    lines.append(f"warnings: {len(log['warnings'])} (see synth.log)")
    table = "\n".join(lines)

    # Worst paths of every unit for the summary file
    details = ["", "worst paths by unit (slack ps, start, end)"]
    for instance, _, _, _, _, paths, internal in rows:
        for slack, start, end in paths:
            details.append(f"{instance:<8} {slack:>9.1f}  {register_name(start)} -> "
                           f"{register_name(end)}")
    details += ["", "worst register-to-register paths by unit (slack ps, start, end)"]
    for instance, _, _, _, _, _, internal in rows:
        for slack, start, end in internal:
            details.append(f"{instance:<8} {slack:>9.1f}  {register_name(start)} -> "
                           f"{register_name(end)}")
    for slack, start, end in output_paths:
        details.append(f"{'outputs':<8} {slack:>9.1f}  {register_name(start)} -> {end}")
    args.summary.write_text(table + "\n" + "\n".join(details) + "\n")

    print(table)
    if failures:
        for failure in failures:
            print(f"FAIL {failure}")
        print(f"synth: FAILED, {len(failures)} problems, summary in {args.summary}")
        return 1
    print(f"synth: passed, summary in {args.summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
