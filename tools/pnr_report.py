#!/usr/bin/env python3
"""Layout, equivalence and netlist simulation summary of make pnr."""

import argparse
import json
import pathlib
import re
import sys

from report_parse import NUMBER, ReportError, parse_results, read_lines, unparsed


# Wall time and exit status of each step
def parse_steps(path, wanted):
    steps = {}
    for line in read_lines(path):
        match = re.match(r"^(\S+) ([0-9]+) ([0-9]+)$", line)
        if not match:
            unparsed(path, line)
        steps[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for name in wanted:
        if name not in steps:
            raise ReportError(f"{path}: step {name} did not run")
    return steps


# Endpoint slacks of one corner and one check
def parse_endpoints(path):
    header = [
        re.compile(r"^(max_delay/setup|min_delay/hold) group clk$"),
        re.compile(r"^\s+Required\s+Actual$"),
        re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
        re.compile(r"^-+$"),
    ]
    endpoint = re.compile(rf"^(\S+) \((\S+)\)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((MET|VIOLATED)\)$")
    slacks = []
    seen = 0
    for line in read_lines(path):
        if not line.strip():
            continue
        if seen < len(header):
            if not header[seen].match(line):
                unparsed(path, line)
            seen += 1
            continue
        match = endpoint.match(line)
        if not match:
            unparsed(path, line)
        slacks.append((float(match.group(5)), match.group(1)))
    if not slacks:
        raise ReportError(f"{path}: no timed endpoint")
    return min(slacks)


# Routed and unrouted signal nets
def parse_nets(path):
    routed = unrouted = None
    names = []
    for line in read_lines(path):
        if match := re.match(r"^routed nets ([0-9]+)$", line):
            routed = int(match.group(1))
        elif match := re.match(r"^unrouted nets ([0-9]+)$", line):
            unrouted = int(match.group(1))
        elif match := re.match(r"^unrouted (\S+)$", line):
            names.append(match.group(1))
        else:
            unparsed(path, line)
    if routed is None or unrouted is None:
        raise ReportError(f"{path}: no net count")
    if unrouted != len(names):
        raise ReportError(f"{path}: {unrouted} unrouted nets counted, {len(names)} listed")
    return routed, unrouted


# Ports without delays and untimed endpoints
def parse_constraints(path):
    lines = read_lines(path)
    if lines[0] != "constraint check":
        unparsed(path, lines[0])
    return [line.strip() for line in lines[1:] if line.strip()]


# Router violations from the metrics of the routing step
def parse_route_metrics(path):
    if not path.is_file():
        raise ReportError(f"{path}: report is missing")
    metrics = json.loads(path.read_text())
    figures = {}
    for key in ("detailedroute__route__drc_errors", "detailedroute__antenna__violating__nets"):
        if key not in metrics:
            raise ReportError(f"{path}: no figure {key}")
        figures[key] = int(metrics[key])
    return figures


def parse_layout_area(path):
    if not path.is_file():
        raise ReportError(f"{path}: report is missing")
    metrics = json.loads(path.read_text())
    for key in ("finish__design__instance__area__stdcell", "finish__design__core__area"):
        if key not in metrics:
            raise ReportError(f"{path}: no figure {key}")
    return float(metrics["finish__design__instance__area__stdcell"]), float(metrics["finish__design__core__area"])


# Time of each stage of the flow, from the table at the end of its log
def parse_flow_stages(path):
    stages = {"1": "load", "2": "floorplan", "3": "place", "4": "cts", "5": "route", "6": "finish"}
    times = {}
    lines = read_lines(path)
    # The flow prints the table after each make goal, so the last one counts
    heads = [index for index, line in enumerate(lines) if re.match(r"^Log\s+Elapsed/s\s+Peak Memory/MB", line)]
    if not heads:
        raise ReportError(f"{path}: no table of stage times")
    first = heads[-1]
    for line in lines[first + 1:]:
        match = re.match(r"^([1-6])_\S+\s+([0-9]+)\s+([0-9]+)\s+\S+$", line)
        if match:
            name = stages[match.group(1)]
            times[name] = times.get(name, 0) + int(match.group(2))
        elif re.match(r"^Total\s+[0-9]+\s+[0-9]+\s*$", line):
            break
        else:
            unparsed(path, line)
    missing = [name for name in stages.values() if name not in times]
    if missing:
        raise ReportError(f"{path}: no time for stage {', '.join(missing)}")
    return times


# Verdict of the equivalence checker
def parse_verdict(path):
    verdicts = [line for line in read_lines(path) if "Verdict:" in line]
    if len(verdicts) != 1:
        raise ReportError(f"{path}: expected one verdict, found {len(verdicts)}")
    match = re.search(r"Verdict: (\S+) \(exit ([0-9]+)\)", verdicts[0])
    if not match:
        unparsed(path, verdicts[0])
    return match.group(1), int(match.group(2))


# Result line of a simulation
def parse_test(path, name):
    lines = read_lines(path)
    passed = any(re.match(rf"^TEST {re.escape(name)} PASSED$", line) for line in lines)
    failed = [line for line in lines if re.match(r"^(ERROR|FATAL|Error:|%Error)", line)
              or "Assertion failed" in line]
    return passed and not failed, (failed[0] if failed else "no PASSED line")


def unit_figures(build, unit, corners, problems):
    unit_dir = build / unit
    flow = unit_dir / "flow"
    signoff = flow / "reports" / "asap7" / unit / "base" / "signoff"
    logs = flow / "logs" / "asap7" / unit / "base"
    figures = {"unit": unit}
    steps = parse_steps(unit_dir / "steps.txt", ["synthesis", "reference", "layout", "equivalence"])
    figures["steps"] = steps
    for name, (seconds, status) in steps.items():
        if status != 0 and name != "equivalence":
            raise ReportError(f"{unit}: step {name} ended with exit {status}")
    figures["flow_stages"] = parse_flow_stages(unit_dir / "layout.log")
    results = parse_results(unit_dir / "syn" / "results.rpt")
    figures["cells"] = int(results["cells"])
    figures["area"] = float(results["area"])
    figures["layout_area"], figures["core_area"] = parse_layout_area(logs / "6_report.json")
    for corner in corners:
        for check in ("setup", "hold"):
            slack, endpoint = parse_endpoints(signoff / f"{check}_{corner}.rpt")
            figures[f"{check}_{corner}"] = slack
            if slack < 0:
                problems.append(f"{unit}: {check} slack {slack:.1f} ps at {corner} to {endpoint}")
    routed, unrouted = parse_nets(signoff / "nets.rpt")
    figures["routed"], figures["unrouted"] = routed, unrouted
    if unrouted:
        problems.append(f"{unit}: {unrouted} unrouted nets")
    route = parse_route_metrics(logs / "5_2_route.json")
    figures["drc"] = route["detailedroute__route__drc_errors"]
    figures["antenna"] = route["detailedroute__antenna__violating__nets"]
    if figures["drc"]:
        problems.append(f"{unit}: {figures['drc']} router DRC violations")
    if figures["antenna"]:
        problems.append(f"{unit}: {figures['antenna']} nets with antenna violations")
    gaps = parse_constraints(signoff / "constraints.rpt")
    if gaps:
        problems.append(f"{unit}: constraint check: {gaps[0]}")
    verdict, code = parse_verdict(unit_dir / "eq" / "eq.log")
    figures["verdict"] = verdict
    if code != 0 or steps["equivalence"][1] != 0:
        problems.append(f"{unit}: equivalence {verdict} (exit {steps['equivalence'][1]})")
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, type=pathlib.Path)
    parser.add_argument("--units", required=True)
    parser.add_argument("--corners", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--summary", required=True, type=pathlib.Path)
    args = parser.parse_args()
    corners = args.corners.split()
    problems = []
    rows = []
    out = []

    try:
        for unit in args.units.split():
            try:
                rows.append(unit_figures(args.build, unit, corners, problems))
            except ReportError as error:
                problems.append(str(error))
                rows.append({"unit": unit})

        # Table of the units
        slack_heads = "".join(f" {check + ' ' + corner:>10}" for corner in corners for check in ("setup", "hold"))
        out.append(f"{'unit':<9} {'cells':>6} {'area um2':>9} {'placed um2':>10}{slack_heads}"
                   f" {'routed':>7} {'unrouted':>8} {'drc':>4}  {'equivalence':<12} {'wall s':>6}")
        for row in rows:
            if "steps" not in row:
                out.append(f"{row['unit']:<9} not complete")
                continue
            slacks = "".join(f" {row[f'{check}_{corner}']:>10.1f}" for corner in corners for check in ("setup", "hold"))
            wall = sum(seconds for seconds, _ in row["steps"].values())
            out.append(f"{row['unit']:<9} {row['cells']:>6} {row['area']:>9.1f} {row['layout_area']:>10.1f}{slacks}"
                       f" {row['routed']:>7} {row['unrouted']:>8} {row['drc']:>4}  {row['verdict']:<12} {wall:>6}")
        out.append("")
        out.append("wall time per step (s)")
        for row in rows:
            if "steps" not in row:
                continue
            out.append(f"  {row['unit']:<9} " + ", ".join(f"{name} {seconds}" for name, (seconds, _) in row["steps"].items())
                       + " (flow stages: " + ", ".join(f"{name} {seconds}" for name, seconds in row["flow_stages"].items()) + ")")

        # Routed units timed together
        assembled = args.build / "assembled"
        steps = parse_steps(assembled / "steps.txt", ["top", "timing"])
        for name, (seconds, status) in steps.items():
            if status != 0:
                raise ReportError(f"routed units together: step {name} ended with exit {status}")
        figures = []
        for corner in corners:
            for check in ("setup", "hold"):
                slack, endpoint = parse_endpoints(assembled / f"{check}_{corner}.rpt")
                figures.append(f"{check} {corner} {slack:.1f}")
                if slack < 0:
                    problems.append(f"routed units together: {check} slack {slack:.1f} ps at {corner} to {endpoint}")
        gaps = parse_constraints(assembled / "constraints.rpt")
        if gaps:
            problems.append(f"routed units together: constraint check: {gaps[0]}")
        out.append("")
        out.append("routed units together, slack (ps): " + ", ".join(figures)
                   + f" ({sum(seconds for seconds, _ in steps.values())} s)")

        # Netlist simulation of the whole design
        gls = args.build / "netlist_sim"
        steps = parse_steps(gls / "steps.txt", [args.test, "reset_x"])
        out.append("")
        for name in (args.test, "reset_x"):
            passed, reason = parse_test(gls / f"{name}.log", name)
            seconds, status = steps[name]
            verdict = "passed" if passed and status == 0 else f"FAILED ({reason})"
            out.append(f"netlist simulation {name}: {verdict}, {seconds} s")
            if verdict != "passed":
                problems.append(f"netlist simulation {name}: {reason}")
        total = read_lines(args.build / "wall.txt")
        match = re.match(r"^total ([0-9]+)$", total[0])
        if not match or len(total) != 1:
            unparsed(args.build / "wall.txt", total[0])
        out.append(f"wall time of all steps: {match.group(1)} s")
    except ReportError as error:
        print("\n".join(out + [f"violation: {problem}" for problem in problems]))
        print(f"pnr: FAILED, {error}")
        return 1

    out.append("")
    out.extend(f"violation: {problem}" for problem in problems)
    text = "\n".join(out)
    args.summary.write_text(text + "\n")
    print(text)
    if problems:
        print(f"pnr: FAILED, {len(problems)} violations")
        return 1
    print("pnr: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
