#!/usr/bin/env python3
"""Reads the reports of synthesis runs into one summary per run and one table.

  synth_report.py unit NAME TOP PARAMETERS DIR   writes DIR/summary.json
  synth_report.py table OUT.rst DIR...           collects the summaries

Either mode exits 1 when a report is missing or does not parse. The table
mode also exits 1 when a run misses the clock by the layout estimate.
"""

import json
import re
import sys
from pathlib import Path

RESULT_RE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of (\d+) ps is (met with|missed by) (-?[\d.]+) ps")
SPEED_RE = re.compile(r"\[FLOW-041\].*would have some (\d+) ps to spare")
PATH_RE = re.compile(
    r"^Path from (\S+) to (\S+): starts at ([-\d.]+), arrives at ([-\d.]+), "
    r"is needed at ([-\d.]+), slack ([-\d.]+)")
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack ([-\d.]+), from (\S+)")
MACRO_RE = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(fake\w+)")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def field(text, key, path):
    match = re.search(rf"^{key} (-?[\d.]+|none)$", text, re.M)
    if not match:
        raise ReportError(f"no '{key}' in {path}")
    value = match.group(1)
    return None if value == "none" else float(value)


def estimate_paths(text):
    """Paths behind the layout estimate, with the number of logic cells on each."""
    paths = []
    current = None
    for line in text.splitlines():
        match = PATH_RE.match(line)
        if match:
            start, end, _, arrival, _, slack = match.groups()
            current = {
                "start": start,
                "end": end,
                "arrival": float(arrival),
                "slack": float(slack),
                "cells": 0,
            }
            paths.append(current)
        elif current and re.match(r"^\s+[-\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+ \(", line):
            current["cells"] += 1
        elif not line.strip():
            current = None
    for path in paths:
        # The first row of a path that leaves a register or macro is that cell itself.
        path["depth"] = path["cells"] - 1 if "/" in path["start"] else path["cells"]
    return paths


def unit(name, top, parameters, directory):
    directory = Path(directory)
    log = read(directory / "synth.log")
    results = read(directory / "results.rpt")
    cells = read(directory / "cells.rpt")
    estimate = read(directory / "estimate.rpt")
    endpoints = read(directory / "endpoints.rpt")

    match = RESULT_RE.search(log)
    if not match:
        raise ReportError(f"no result line in {directory / 'synth.log'}")
    count, registers, area, period, verdict, slack = match.groups()
    slack = float(slack) if verdict == "met with" else -float(slack)

    warnings = [line[len("Warning: "):] for line in log.splitlines()
                if line.startswith("Warning: ")]
    speed = SPEED_RE.search(log)
    elapsed = re.search(r"^elapsed (\d+) s$", log, re.M)

    macros = {}
    for line in cells.splitlines():
        found = MACRO_RE.match(line)
        if found:
            macros[found.group(2)] = macros.get(found.group(2), 0) + int(found.group(1))

    paths = estimate_paths(estimate)
    if not paths:
        raise ReportError(f"no paths in {directory / 'estimate.rpt'}")
    paths.sort(key=lambda path: path["slack"])

    failing = []
    for line in endpoints.splitlines():
        found = ENDPOINT_RE.match(line)
        if found and float(found.group(2)) < 0:
            failing.append({
                "end": found.group(1),
                "slack": float(found.group(2)),
                "start": found.group(3),
            })

    summary = {
        "name": name,
        "top": top,
        "parameters": parameters,
        "cells": int(count),
        "registers": int(registers),
        "macros": macros,
        "area": float(area),
        "period": int(period),
        "slack": slack,
        "clock_out_of_reach": "[FLOW-042]" in log,
        "speed_spare": int(speed.group(1)) if speed else None,
        "ideal_wns": field(results, "worst slack", directory / "results.rpt"),
        "ideal_tns": field(results, "total negative slack", directory / "results.rpt"),
        "seconds": int(elapsed.group(1)) if elapsed else None,
        "warnings": warnings,
        "paths": paths[:8],
        "failing_endpoints": failing,
    }
    (directory / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")

    print(f"{name}: {summary['cells']} cells, area {summary['area']:.1f} um2, "
          f"slack {slack:.0f} ps (ideal clocks {summary['ideal_wns'] or 0:.0f} ps), "
          f"deepest {max(path['depth'] for path in paths)} cells")
    return 0


def rst_table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)), rule]
    for row in rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    lines.append(rule)
    return "\n".join(lines)


def table(out, directories):
    summaries = []
    missing = []
    for directory in directories:
        path = Path(directory) / "summary.json"
        if path.is_file():
            summaries.append(json.loads(path.read_text()))
        else:
            missing.append(directory)

    header = ["Run", "Top", "Parameters", "Cells", "Registers", "Macros", "Area (um2)",
              "Slack (ps)", "Ideal WNS (ps)", "Ideal TNS (ps)", "Depth", "Time (s)"]
    rows = []
    for summary in summaries:
        macros = sum(summary["macros"].values())
        slack = f"{summary['slack']:.0f}"
        if summary["clock_out_of_reach"]:
            slack += " (out of reach)"
        rows.append([
            summary["name"], summary["top"], summary["parameters"], summary["cells"],
            summary["registers"], macros, f"{summary['area']:.1f}", slack,
            f"{summary['ideal_wns'] or 0:.0f}", f"{summary['ideal_tns'] or 0:.0f}",
            max(path["depth"] for path in summary["paths"]), summary["seconds"],
        ])
    text = [rst_table(header, rows), ""]

    for summary in summaries:
        text.append(f"{summary['name']}: latest paths by the layout estimate")
        path_rows = [[f"{path['slack']:.0f}", path["depth"], path["start"], path["end"]]
                     for path in summary["paths"][:4]]
        text.append(rst_table(["Slack", "Depth", "Start", "End"], path_rows))
        failing = summary["failing_endpoints"]
        text.append(f"{len(failing)} endpoints with negative slack under ideal clocks")
        for warning in summary["warnings"]:
            text.append(f"warning {warning}")
        text.append("")
    for directory in missing:
        text.append(f"{directory}: no summary, the run failed")
    late = [summary for summary in summaries if summary["slack"] < 0]
    for summary in late:
        text.append(f"{summary['name']}: negative slack {summary['slack']:.0f} ps")

    Path(out).write_text("\n".join(text) + "\n")
    print("\n".join(text))
    return 1 if missing or late else 0


def main(argv):
    try:
        if len(argv) == 6 and argv[1] == "unit":
            return unit(*argv[2:])
        if len(argv) >= 3 and argv[1] == "table":
            return table(argv[2], argv[3:])
    except ReportError as error:
        print(f"synth_report.py: {error}", file=sys.stderr)
        return 1
    print(__doc__, file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
