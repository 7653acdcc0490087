#!/usr/bin/env python3
# Usage: coverage_report.py MERGED_DAT EXCLUSIONS --lists FILELIST... [--points DIR...] [--minimum PERCENT]
# Prints line and branch coverage of every rtl/ file that the file lists name,
# and every covergroup bin, from a merged Verilator coverage file. The points
# of the C++ that Verilator wrote for each shipped build (--points) join the
# denominator, so a point or a file that no run reaches counts as a miss.
import argparse
import os
import re
import sys
from collections import defaultdict

INSERT = re.compile(r'__vlCoverInsert\([^,]+, first, \w+, "([^"]*)", (\d+), (\d+), "[^"]*", '
                    r'"(v_line|v_branch)/[^"]*", "([^"]*)", "([^"]*)"')


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)\s*$", line)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


# Every point that Verilator placed in a build, each with a count of zero.
def read_build_points(directory):
    points = []
    names = [name for name in os.listdir(directory) if name.endswith(".cpp")]
    if not names:
        raise OSError(f"no C++ in {directory}")
    for name in names:
        with open(os.path.join(directory, name), encoding="latin-1") as handle:
            for match in INSERT.finditer(handle.read()):
                filename, line, column, page, comment, span = match.groups()
                fields = {"f": filename, "l": line, "n": column, "o": comment, "S": span,
                          "t": "line" if page == "v_line" else "branch"}
                points.append((fields, 0))
    return points


def read_file_lists(paths):
    files = []
    for path in paths:
        with open(path) as handle:
            for line in handle:
                text = line.split("//")[0].strip()
                if not text or text.startswith(("+", "-")):
                    continue
                if text not in files:
                    files.append(text)
    return files


def span_lines(span, first):
    lines = set()
    for part in (span or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    exclusions = []
    problems = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                problems.append(f"{path}:{number}: exclusion without a reason")
                continue
            target = fields[0]
            match = re.match(r"(rtl/\S+):(\d+)(?:-(\d+))?$", target)
            if match:
                low = int(match.group(2))
                high = int(match.group(3) or low)
                exclusions.append({"file": match.group(1), "low": low, "high": high,
                                   "text": text, "used": 0})
            elif target.startswith("bin:"):
                exclusions.append({"bin": target[4:], "text": text, "used": 0})
            else:
                problems.append(f"{path}:{number}: cannot read '{target}'")
    return exclusions, problems


def excluded(exclusions, filename, line):
    for exclusion in exclusions:
        if exclusion.get("file") == filename and exclusion["low"] <= line <= exclusion["high"]:
            exclusion["used"] += 1
            return True
    return False


# The targets that the coverage line of the known-failure list allows, or None.
def known_targets(path):
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "coverage":
                return set(fields[1].split(",")) if len(fields) > 1 else set()
    return None


# Class covergroups carry Verilator's prefix for an anonymous class member.
def bin_name(fields):
    return fields.get("h", "").replace("__vlAnonCG_", "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("exclusions")
    parser.add_argument("--lists", nargs="+", required=True)
    parser.add_argument("--points", nargs="*", default=[])
    parser.add_argument("--minimum", type=float, default=90.0)
    arguments = parser.parse_args()
    minimum = arguments.minimum

    failures = []
    points = read_points(arguments.merged)
    for directory in arguments.points:
        try:
            points += read_build_points(directory)
        except OSError as error:
            failures.append(f"build points: {error}")
    listed = read_file_lists(arguments.lists)
    exclusions, problems = read_exclusions(arguments.exclusions)
    failures += problems

    # Points of one source line or branch are summed over every instance and testbench.
    lines = defaultdict(int)
    branches = defaultdict(int)
    bins = defaultdict(int)
    skipped_lines = set()
    skipped_branches = set()
    for fields, count in points:
        kind = fields.get("t")
        filename = fields.get("f", "")
        if kind == "covergroup":
            bins[bin_name(fields)] += count
            continue
        if not filename.startswith("rtl/"):
            continue
        line = int(fields.get("l", "0"))
        if kind == "line":
            for covered in span_lines(fields.get("S"), line):
                if excluded(exclusions, filename, covered):
                    skipped_lines.add((filename, covered))
                    continue
                lines[(filename, covered)] += count
        elif kind == "branch":
            key = (filename, line, fields.get("n"), fields.get("o"))
            if excluded(exclusions, filename, line):
                skipped_branches.add(key)
                continue
            branches[key] += count
        else:
            failures.append(f"point of unknown type '{kind}' in {filename}:{line}")

    # LINES AND BRANCHES
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (filename, _), count in lines.items():
        per_file[filename][1] += 1
        per_file[filename][0] += count > 0
    for (filename, *_), count in branches.items():
        per_file[filename][3] += 1
        per_file[filename][2] += count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    def cell(hit, total):
        return f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%" if total else f"{'none':>19}"

    # A listed file without points of its own either holds no statement (an
    # instance alone) or was excluded whole. Both are said.
    excluded_files = {filename for filename, _ in skipped_lines}
    excluded_files |= {key[0] for key in skipped_branches}
    print(f"{'file':<44} {'lines':>19} {'branches':>19}")
    for filename in listed + sorted(set(per_file) - set(listed)):
        line_hit, line_total, branch_hit, branch_total = per_file[filename]
        note = ""
        if not os.path.isfile(filename):
            failures.append(f"{filename} of the file lists does not exist")
            note = "  MISSING"
        elif line_total + branch_total == 0:
            note = "  all excluded" if filename in excluded_files else "  no statement"
        elif filename not in listed:
            note = "  not in a shipped list"
        print(f"{filename:<44} {cell(line_hit, line_total)} {cell(branch_hit, branch_total)}{note}")
    line_hit = sum(count > 0 for count in lines.values())
    branch_hit = sum(count > 0 for count in branches.values())
    line_percent = percent(line_hit, len(lines))
    branch_percent = percent(branch_hit, len(branches))
    print(f"rtl/ lines {line_hit} of {len(lines)} ({line_percent:.1f}%),"
          f" branches {branch_hit} of {len(branches)} ({branch_percent:.1f}%),"
          f" {len(skipped_lines)} line and {len(skipped_branches)} branch points excluded")

    # COVERGROUP BINS
    short = []
    print(f"\ncovergroup bins: {sum(count > 0 for count in bins.values())} of {len(bins)} hit")
    for name in sorted(bins):
        state = "hit" if bins[name] else "UNHIT"
        if not bins[name]:
            waiver = [exclusion for exclusion in exclusions if exclusion.get("bin") == name]
            if waiver:
                waiver[0]["used"] += 1
                state = "excluded"
            else:
                short.append(("covergroup_bins", f"covergroup bin {name} never hit"))
        print(f"  {name:<60} {bins[name]:>8} {state}")

    for exclusion in exclusions:
        if not exclusion["used"]:
            failures.append(f"exclusion matches nothing: {exclusion['text']}")
    if not lines or not branches:
        failures.append("no line or branch point of rtl/ in the coverage data")
    # A figure below the minimum or an unhit bin is a missed target. When the
    # coverage line of the known failures names every target missed, they are
    # reported apart like a known test failure. Every other problem fails.
    if not bins:
        failures.append("no covergroup bin in the coverage data")
    if line_percent < minimum:
        short.append(("line_coverage",
                      f"line coverage {line_percent:.1f}% is below {minimum:.0f}%"))
    if branch_percent < minimum:
        short.append(("branch_coverage",
                      f"branch coverage {branch_percent:.1f}% is below {minimum:.0f}%"))
    allowed = known_targets(os.environ.get("KNOWN_LIST", "dv/known_failures.list"))

    print()
    if short and allowed is not None and all(target in allowed for target, _ in short):
        for target, text in short:
            print(f"KNOWN-FAIL coverage: missed {target} ({text})")
    else:
        failures += [text for _, text in short]
        if allowed is not None and not short:
            print("FIXED coverage: listed as known, now reaches the minimum")
    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage: " + ("PASS" if not failures else f"FAIL, {len(failures)} problems"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
