#!/usr/bin/env python3
# Usage: check_review.py [TEST_LIST]
# Fails when a row of the review record or a test of the test plan names a test that
# dv/tests.list does not hold, or when a review row names no test at all. A review row
# may also name a bound checker, one of its assertion or cover labels, or make TARGET.
import pathlib
import re
import sys

REVIEW = pathlib.Path("doc/design_review.rst")
PLAN = pathlib.Path("doc/test_plan.rst")
CHECKERS = pathlib.Path("dv/checkers")
MAKEFILE = pathlib.Path("Makefile")


def read_tests(path):
    names = set()
    tops = set()
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) < 4:
            raise SystemExit(f"{path}: row without a top module: {line}")
        names.add(fields[0])
        tops.add(fields[3])
    return names, tops


def make_targets():
    targets = set()
    for line in MAKEFILE.read_text().splitlines():
        match = re.match(r"^([a-z][\w .-]*):(?!=)", line)
        if match:
            targets.update(match.group(1).split())
    return targets


def assertion_labels():
    """Labels of the concurrent assertions and cover points of the bound checkers."""
    labels = set()
    for path in CHECKERS.glob("*.sv"):
        lines = path.read_text().splitlines()
        for number, line in enumerate(lines):
            match = re.match(r"^\s*(\w+)\s*:\s*(.*)$", line)
            if not match:
                continue
            rest = match.group(2) or (lines[number + 1] if number + 1 < len(lines) else "")
            if re.match(r"\s*(assert|cover|assume)\b", rest):
                labels.add(match.group(1))
    return labels


def list_tables(path):
    """Yields (header, rows) for every list-table, each row a list of cell texts."""
    table = None
    cell = None
    for line in path.read_text().splitlines():
        if line.startswith(".. list-table::"):
            table = []
            continue
        if table is None:
            continue
        if line.startswith("   * - "):
            table.append([line[7:].strip()])
        elif line.startswith("     - ") and table:
            table[-1].append(line[7:].strip())
        elif line.startswith("       ") and table:
            table[-1][-1] += " " + line.strip()
        elif line.strip() == "" or line.startswith("   :"):
            continue
        else:
            if table:
                yield table[0], table[1:]
            table = None
    if table:
        yield table[0], table[1:]


def outside_parentheses(text):
    previous = None
    while previous != text:
        previous = text
        text = re.sub(r"\([^()]*\)", "", text)
    return text


def literals(text):
    return re.findall(r"``([^`]+)``", text)


def main():
    test_list = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "dv/tests.list")
    names, tops = read_tests(test_list)
    targets = make_targets()
    checkers = {path.stem for path in CHECKERS.glob("*.sv")} | assertion_labels()
    errors = []

    # A test plan name may stand for its rows on both builds.
    def is_test(name):
        return name in names or name in tops or {name + "_large", name + "_small"} & names

    # REVIEW RECORD
    rows = 0
    for header, table in list_tables(REVIEW):
        if not header or header[0] != "id":
            continue
        column = header.index("covered by")
        for row in table:
            rows += 1
            case = row[0]
            if len(row) <= column:
                errors.append(f"{REVIEW}: row {case} has no covered-by cell")
                continue
            found = 0
            for name in literals(outside_parentheses(row[column])):
                if is_test(name):
                    found += 1
                elif name.startswith("make ") and name.split()[1] in targets:
                    continue
                elif name in checkers:
                    continue
                else:
                    errors.append(f"{REVIEW}: row {case} names {name}, which is not a test of {test_list}")
            if found == 0:
                errors.append(f"{REVIEW}: row {case} names no test of {test_list}")
    if rows == 0:
        errors.append(f"{REVIEW}: no review row found")

    # TEST PLAN
    plan_rows = 0
    for header, table in list_tables(PLAN):
        if not header or header[0] not in ("test", "case"):
            continue
        for row in table:
            plan_rows += 1
            cells = [row[0]] if header[0] == "test" else [outside_parentheses(cell) for cell in row[1:]]
            for cell in cells:
                for name in literals(cell):
                    if not is_test(name) and not (name.startswith("make ") and name.split()[1] in targets):
                        errors.append(f"{PLAN}: row {row[0]} names {name}, which is not a test of {test_list}")
    if plan_rows == 0:
        errors.append(f"{PLAN}: no test table found")

    for error in errors:
        print(error)
    if errors:
        print(f"check_review: {len(errors)} problems")
        return 1
    print(f"check_review: {rows} review rows and {plan_rows} test plan rows name existing tests")
    return 0


if __name__ == "__main__":
    sys.exit(main())
