"""Line parsing shared by the synthesis and layout summaries."""

import re

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"
STAMP = re.compile(r"^# generated-by: gatesyn ")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: report is missing")
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"{path}: report is empty")
    return lines


def strip_stamp(path, lines):
    if not STAMP.match(lines[0]):
        raise ReportError(f"{path}: first line is not the tool stamp")
    return lines[1:]


def unparsed(path, line):
    raise ReportError(f"{path}: unparsed line '{line.strip()}'")


# Cells, area, slack and run figures of one netlist
def parse_results(path):
    patterns = {
        "cells": re.compile(r"^cells ([0-9]+)$"),
        "registers": re.compile(r"^registers ([0-9]+)$"),
        "area": re.compile(rf"^area ({NUMBER})$"),
        "worst_slack": re.compile(rf"^worst slack ({NUMBER}|none)$"),
        "total_negative_slack": re.compile(rf"^total negative slack ({NUMBER})$"),
        "cpu": re.compile(rf"^cpu ({NUMBER}) s$"),
        "memory": re.compile(r"^peak memory ([0-9]+) MB$"),
    }
    notes = re.compile(r"^slacks are by ideal clocks")
    results = {}
    for line in strip_stamp(path, read_lines(path)):
        if not line.strip() or notes.match(line):
            continue
        for key, pattern in patterns.items():
            match = pattern.match(line)
            if match:
                results[key] = match.group(1)
                break
        else:
            unparsed(path, line)
    missing = [key for key in patterns if key not in results]
    if missing:
        raise ReportError(f"{path}: no figure for {', '.join(missing)}")
    return results
