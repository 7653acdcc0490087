#!/usr/bin/env python3
"""Reads the reports of one layout run, or tabulates several runs.

check_layout.py run NAME FLOW_DIR OUT_JSON
check_layout.py table OUT_RST RUN_DIR...

A missing report or section, or a line that is not understood, fails the run.
"""

import json
import re
import sys
from pathlib import Path

STAGES = [
    "1_synth", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
    "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
    "5_3_fillcell", "6_1_fill", "6_report",
]
CORNERS = ["WC", "BC"]
DELAYS = {"max": "setup", "min": "hold"}

GROUP = re.compile(r"^(max_delay/setup|min_delay/hold|recovery|removal)\S* group (\S+)$")
HEADER = re.compile(r"^\s+Required\s+Actual$|^Endpoint\s+Delay\s+Delay\s+Slack$|^-+$")
ENDPOINT = re.compile(
    r"^(?P<pin>\S+)(?: \((?P<cell>[^)]+)\))?\s+(?P<required>-?[\d.]+)\s+"
    r"(?P<actual>-?[\d.]+)\s+(?P<slack>-?[\d.]+) \((?:MET|VIOLATED)\)$")
PATH_LINE = [
    re.compile(r"^(Startpoint|Endpoint): (?P<name>\S+)"),
    re.compile(r"^\s+\(.*\)$"),
    re.compile(r"^(Path Group|Path Type|Corner): \S+$"),
    re.compile(r"^\s*Delay\s+Time\s+Description$"),
    re.compile(r"^-+$"),
    re.compile(r"^\s*-?[\d.]+(\s+-?[\d.]+)?\s+\S.*$"),
]
SLACK = re.compile(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)$")
ROUTING = re.compile(r"^(routed|unrouted) nets (\d+)$")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\.")
STEPS = {
    "floorplan": ("2_1_floorplan", "2_3_floorplan_tapcell", "2_4_floorplan_pdn"),
    "macros": ("2_2_floorplan_macro",),
    "placement": ("3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
                  "3_4_place_resized", "3_5_place_dp"),
    "clock tree": ("4_1_cts",),
    "global route": ("5_1_grt",),
    "detailed route": ("5_2_route",),
    "finish": ("5_3_fillcell", "6_1_fill", "6_report"),
}


class ReportError(Exception):
    pass


def fail(message):
    raise ReportError(message)


def read_json(path):
    if not path.is_file():
        fail(f"missing report {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        fail(f"{path}: {error}")


def metric(metrics, key, path):
    if key not in metrics:
        fail(f"{path}: no {key}")
    return metrics[key]


def read_endpoints(path):
    """Worst slack, and how many of the listed endpoints violate, of an end-format report."""
    if not path.is_file():
        fail(f"missing report {path}")
    groups = 0
    slacks = []
    worst = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or HEADER.match(line):
            continue
        if GROUP.match(line):
            groups += 1
            continue
        match = ENDPOINT.match(line)
        if not match:
            fail(f"{path}:{number}: unparsed line: {line}")
        slack = float(match["slack"])
        slacks.append(slack)
        if worst is None or slack < worst[0]:
            worst = (slack, match["pin"])
    if groups == 0 or not slacks:
        fail(f"{path}: no path group with endpoints")
    return worst, sum(1 for slack in slacks if slack < 0)


def read_path(path):
    """Start and end of the path of least slack in a full-format report of one path per group."""
    if not path.is_file():
        fail(f"missing report {path}")
    paths = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        for pattern in PATH_LINE:
            match = pattern.match(line)
            if match:
                break
        else:
            fail(f"{path}:{number}: unparsed line: {line}")
        if pattern is PATH_LINE[0]:
            if match[1] == "Startpoint":
                paths.append({})
            if paths:
                paths[-1].setdefault(match[1].lower(), match["name"])
        slack = SLACK.match(line)
        if slack and paths:
            paths[-1]["slack"] = float(slack[1])
    paths = [points for points in paths if {"startpoint", "endpoint", "slack"} <= set(points)]
    if not paths:
        fail(f"{path}: no path with a startpoint, endpoint and slack")
    worst = min(paths, key=lambda points: points["slack"])
    return worst["startpoint"], worst["endpoint"]


def read_routing(path):
    if not path.is_file():
        fail(f"missing report {path}")
    counts = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = ROUTING.match(line)
        if not match:
            fail(f"{path}:{number}: unparsed line: {line}")
        counts[match[1]] = int(match[2])
    if set(counts) != {"routed", "unrouted"}:
        fail(f"{path}: routed and unrouted counts missing")
    return counts


def stage_reached(logs):
    """The last stage in order with its metrics and a log that holds no error line."""
    reached = None
    for stage in STAGES:
        log = logs / f"{stage}.log"
        if not log.is_file() or not (logs / f"{stage}.json").is_file() or any(
                line.startswith("Error:") for line in log.read_text(errors="replace").splitlines()):
            break
        reached = stage
    return reached


def stage_times(logs):
    """Wall seconds of each finished stage, and the stage still running with its time so far."""
    times = {}
    for stage in STAGES:
        log = logs / f"{stage}.log"
        if not log.is_file():
            continue
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, seconds = match.groups()
                times[stage] = round(int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds), 1)
    running = None
    for log in logs.glob("*.tmp.log"):
        finished = [logs / f"{stage}.log" for stage in times]
        since = max((path.stat().st_mtime for path in finished), default=log.stat().st_ctime)
        running = {"stage": log.name.removesuffix(".tmp.log"),
                   "seconds": round(log.stat().st_mtime - since, 1)}
    return times, running


def check_run(name, flow_dir, out_json):
    logs = flow_dir / "logs" / "asap7" / name / "base"
    reports = flow_dir / "reports" / "asap7" / name / "base"
    result = {"run": name, "stage": stage_reached(logs), "pass": False}
    result["stage_s"], result["running"] = stage_times(logs)
    errors = []
    if result["stage"] != STAGES[-1]:
        errors.append(f"{name}: flow stopped after stage {result['stage']}")
    try:
        route_path = logs / "5_2_route.json"
        route = read_json(route_path)
        result["drc"] = metric(route, "detailedroute__route__drc_errors", route_path)
    except ReportError as error:
        errors.append(str(error))
    try:
        final_path = logs / "6_report.json"
        final = read_json(final_path)
        instances = metric(final, "finish__design__instance__count", final_path)
        physical = sum(
            metric(final, f"finish__design__instance__count__class:{kind}", final_path)
            for kind in ("fill_cell", "tap_cell"))
        result["macros"] = metric(final, "finish__design__instance__count__macros", final_path)
        result["cells"] = instances - physical - result["macros"]
        result["area_um2"] = round(
            metric(final, "finish__design__instance__area", final_path), 1)
        result["core_um2"] = round(metric(final, "finish__design__core__area", final_path), 1)
        result["utilization"] = round(
            metric(final, "finish__design__instance__utilization", final_path), 3)

        result.update(read_routing(reports / "6_routing.rpt"))

        for corner in CORNERS:
            for delay, check in DELAYS.items():
                (slack, endpoint), violators = read_endpoints(
                    reports / f"6_{corner}_{delay}.rpt")
                start, end = read_path(reports / f"6_{corner}_{delay}_path.rpt")
                result[f"{check}_{corner}"] = {
                    "slack_ps": slack, "listed_violators": violators, "start": start, "end": end}

    except ReportError as error:
        errors.append(str(error))
    if errors:
        result["errors"] = errors
    else:
        result["pass"] = (result["unrouted"] == 0 and result["drc"] == 0 and all(
            result[f"{check}_{corner}"]["slack_ps"] >= 0
            for corner in CORNERS for check in DELAYS.values()))
    Path(out_json).write_text(json.dumps(result, indent=2) + "\n")
    if errors:
        for error in errors:
            print(f"check_layout: {error}", file=sys.stderr)
        return 1
    if not result["pass"]:
        print(f"check_layout: {name} misses sign-off, see {out_json}", file=sys.stderr)
        return 1
    print(f"check_layout: {name} routed and met at {' and '.join(CORNERS)}")
    return 0


def read_word(path, words):
    if not path.is_file():
        return "not run"
    text = path.read_text().strip()
    if text.split(" ")[0] not in words:
        fail(f"{path}: unparsed line: {text}")
    return text


def rst_table(columns, rows):
    widths = [max(len(column), *(len(row[index]) for row in rows)) if rows else len(column)
              for index, column in enumerate(columns)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(c.ljust(w) for c, w in zip(columns, widths)), rule]
    lines += ["  ".join(c.ljust(w) for c, w in zip(row, widths)).rstrip() for row in rows]
    lines.append(rule)
    return lines


def table(out_rst, run_dirs):
    columns = ["Run", "Stage", "Cells", "Macros", "Area (um2)",
               "WC setup", "WC hold", "BC setup", "BC hold", "DRC", "Unrouted",
               "Equivalence", "Cores", "Time (s)"]
    step_columns = ["Run", *(f"{step} (s)" for step in STEPS)]
    rows = []
    step_rows = []
    status = 0
    for run_dir in map(Path, run_dirs):
        try:
            run = read_json(run_dir / "layout.json")
            elapsed_path = run_dir / "elapsed_s"
            elapsed = elapsed_path.read_text().strip() if elapsed_path.is_file() else ""
            if elapsed and not elapsed.isdigit():
                fail(f"{run_dir / 'elapsed_s'}: unparsed line: {elapsed}")
            equivalence = read_word(run_dir / "eq" / "result", {"proved", "failed"})
            cores_path = run_dir / "cores"
            cores = cores_path.read_text().strip() if cores_path.is_file() else ""
            if cores and not cores.isdigit():
                fail(f"{cores_path}: unparsed line: {cores}")
        except ReportError as error:
            print(f"check_layout: {error}", file=sys.stderr)
            status = 1
            continue

        def slack(key):
            return f"{run[key]['slack_ps']:+.1f}" if key in run else ""

        rows.append([
            run["run"], run["stage"] or "none", f"{run.get('cells', '')}",
            f"{run.get('macros', '')}", f"{run.get('area_um2', '')}",
            slack("setup_WC"), slack("hold_WC"), slack("setup_BC"), slack("hold_BC"),
            f"{run.get('drc', '')}", f"{run.get('unrouted', '')}", equivalence, cores, elapsed])

        stage_s = run.get("stage_s", {})
        running = run.get("running") or {}
        step_row = [run["run"]]
        for stages in STEPS.values():
            if running.get("stage") in stages:
                seconds = sum(stage_s.get(stage, 0) for stage in stages) + running["seconds"]
                step_row.append(f"{seconds:.0f} (running)")
            elif any(stage in stage_s for stage in stages):
                step_row.append(f"{sum(stage_s.get(stage, 0) for stage in stages):.0f}")
            else:
                step_row.append("")
        step_rows.append(step_row)
    lines = rst_table(columns, rows) + [""] + rst_table(step_columns, step_rows)
    Path(out_rst).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return status


def main(argv):
    if len(argv) == 5 and argv[1] == "run":
        return check_run(argv[2], Path(argv[3]), argv[4])
    if len(argv) >= 4 and argv[1] == "table":
        return table(argv[2], argv[3:])
    print(__doc__, file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
