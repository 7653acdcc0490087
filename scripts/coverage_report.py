#!/usr/bin/env python3
# Usage: coverage_report.py MERGED_DAT EXCLUSIONS [MINIMUM_PERCENT]
# Prints line and branch coverage of the rtl/ files and every covergroup bin
# from a merged Verilator coverage file, and fails below the minimum, on an
# unhit bin that is not excluded, or on an exclusion that matches nothing.
import os
import re
import sys
from collections import defaultdict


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


def known_reason(path):
    with open(path) as handle:
        for line in handle:
            fields = line.split(None, 1)
            if fields and fields[0] == "coverage":
                return fields[1].strip() if len(fields) > 1 else ""
    return None


def main():
    merged, exclusion_path = sys.argv[1], sys.argv[2]
    minimum = float(sys.argv[3]) if len(sys.argv) > 3 else 90.0
    points = read_points(merged)
    exclusions, problems = read_exclusions(exclusion_path)

    # Points of one source line or branch are summed over every instance and testbench.
    lines = defaultdict(int)
    branches = defaultdict(int)
    bins = defaultdict(int)
    skipped_lines = skipped_branches = 0
    for fields, count in points:
        kind = fields.get("t")
        filename = fields.get("f", "")
        if kind == "covergroup":
            bins[fields.get("h", "")] += count
            continue
        if not filename.startswith("rtl/"):
            continue
        line = int(fields.get("l", "0"))
        if kind == "line":
            for covered in span_lines(fields.get("S"), line):
                if excluded(exclusions, filename, covered):
                    skipped_lines += 1
                    continue
                lines[(filename, covered)] += count
        elif kind == "branch":
            if excluded(exclusions, filename, line):
                skipped_branches += 1
                continue
            branches[(filename, line, fields.get("n"), fields.get("o"))] += count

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

    print(f"{'file':<44} {'lines':>13} {'branches':>13}")
    for filename in sorted(per_file):
        line_hit, line_total, branch_hit, branch_total = per_file[filename]
        print(f"{filename:<44} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_hit = sum(count > 0 for count in lines.values())
    branch_hit = sum(count > 0 for count in branches.values())
    line_percent = percent(line_hit, len(lines))
    branch_percent = percent(branch_hit, len(branches))
    print(f"rtl/ lines {line_hit} of {len(lines)} ({line_percent:.1f}%),"
          f" branches {branch_hit} of {len(branches)} ({branch_percent:.1f}%),"
          f" {skipped_lines} line and {skipped_branches} branch points excluded")

    # COVERGROUP BINS
    failures = list(problems)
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
                short.append(f"covergroup bin {name} never hit")
        print(f"  {name:<60} {bins[name]:>8} {state}")

    for exclusion in exclusions:
        if not exclusion["used"]:
            failures.append(f"exclusion matches nothing: {exclusion['text']}")
    if not lines or not branches:
        failures.append("no line or branch point of rtl/ in the coverage data")
    # A figure below the minimum or an unhit bin is a missed target. Listed as
    # coverage in the known failures, it is reported apart like a known test
    # failure. Every other problem fails.
    if not bins:
        short.append("no covergroup bin in the coverage data")
    if line_percent < minimum:
        short.append(f"line coverage {line_percent:.1f}% is below {minimum:.0f}%")
    if branch_percent < minimum:
        short.append(f"branch coverage {branch_percent:.1f}% is below {minimum:.0f}%")
    reason = known_reason(os.environ.get("KNOWN_LIST", "dv/known_failures.list"))

    print()
    if short and reason is not None:
        for text in short:
            print(f"KNOWN-FAIL {text}: {reason}")
    else:
        failures += short
        if reason is not None:
            print("FIXED coverage: listed as known, now reaches the minimum")
    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage: " + ("PASS" if not failures else f"FAIL, {len(failures)} problems"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
