#!/usr/bin/env python3
# Merges the CPU seconds of runner durations files into the seconds list.
import argparse
import os

HEADER = """\
# CPU seconds of the rows and Verilator builds of make test and make
# test-long, which the runner starts longest first. Written by
# scripts/update_seconds.py from the durations files that the runner leaves
# (build/tests/durations), so a figure is that of the last run merged here.
# A row not named here counts as 60 s, a build as 30 s.
"""


def read_names(lists):
    names = set()
    for path in lists:
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if fields and not fields[0].startswith("#"):
                    names.add(fields[0])
    return names


def read_figures(path):
    figures = {}
    if not os.path.exists(path):
        return figures
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) >= 2 and not fields[0].startswith("#"):
                figures[fields[0]] = float(fields[1])
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("durations", nargs="+")
    parser.add_argument("--list", default="dv/test_seconds.list")
    parser.add_argument("--tests", nargs="+", default=["dv/tests.list", "dv/tests_long.list"])
    arguments = parser.parse_args()

    names = read_names(arguments.tests)
    figures = read_figures(arguments.list)

    # Rows of a seed sweep are not rows of the lists and are left out. A row
    # or build under half a second still counts as one.
    for path in arguments.durations:
        merged = 0
        for name, seconds in read_figures(path).items():
            if not name.startswith("build/") and name not in names:
                continue
            figures[name] = seconds
            merged += 1
        print(f"{path}: {merged} figures merged")

    builds = sorted((item for item in figures.items() if item[0].startswith("build/")),
                    key=lambda item: -item[1])
    rows = sorted((item for item in figures.items()
                   if not item[0].startswith("build/") and item[0] in names),
                  key=lambda item: -item[1])
    with open(arguments.list, "w") as handle:
        handle.write(HEADER)
        for name, seconds in builds + rows:
            handle.write(f"{name} {max(1, round(seconds))}\n")


if __name__ == "__main__":
    main()
