#!/usr/bin/env python3
"""Draw mutant lines with shuf and append them to the mutant table.

Usage: mutants_draw.py COUNT KIND [UNIT ...]

KIND is control, data or any. Half of the table is drawn from control lines.
"""

import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.tsv"
SEED = ROOT / "mutants" / "seed"
TESTS = ROOT / "dv" / "tests.list"
EXCLUDED = {"common", "include", "models"}

# FAULT OPERATORS
# Each entry is (name, pattern, replacement). The first match on the line is
# replaced. A replacement may be a function of the match.
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("lt_to_le", r"(?<![<=!]) < (?!=)", " <= "),
    ("gt_to_ge", r"(?<![>=]) > (?!=)", " >= "),
    ("add_to_sub", r" \+ ", " - "),
    ("sub_to_add", r" - ", " + "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("band_to_bor", r" & ", " | "),
    ("bor_to_band", r" \| ", " & "),
    ("bit_flip", r"1'b([01])", lambda m: "1'b" + ("0" if m.group(1) == "1" else "1")),
    ("const_inc", r"(\d+)'d(\d+)", lambda m: f"{m.group(1)}'d{int(m.group(2)) + 1}"),
    ("invert_if", r"\bif \((.*)\) begin", lambda m: f"if (!({m.group(1)})) begin"),
    ("drop_term", r" && !?[A-Za-z_][\w.]*(\[[^\]]*\])?", ""),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|==|!=| < | > | <= .*[<>=]|&&|\|\||\?")
DECLARATION = re.compile(r"^\s*(localparam|parameter|input|output|inout|wire|reg|integer|genvar|`)")
# Loop headers only count elaboration steps, so a fault there does not build.
LOOP_HEADER = re.compile(r"^\s*for\s*\(")


def kind_of(code):
    return "control" if CONTROL.search(code) else "data"


def candidates(units, kind):
    rows = []
    for path in sorted((ROOT / "rtl").glob("*/*.v")):
        unit = path.parent.name
        if unit in EXCLUDED or (units and unit not in units):
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if DECLARATION.match(code) or LOOP_HEADER.match(code):
                continue
            if kind != "any" and kind_of(code) != kind:
                continue
            if code.strip() and any(re.search(op[1], code) for op in OPERATORS):
                rows.append(f"{path.relative_to(ROOT)}:{number}")
    return rows


def existing():
    drawn = set()
    last_id = 0
    for text in TABLE.read_text().splitlines():
        fields = text.split("\t")
        if text.startswith("#") or fields[0] == "id":
            continue
        drawn.add(f"{fields[2]}:{fields[3]}")
        last_id = max(last_id, int(fields[0].lstrip("m")))
    return drawn, last_id


def default_test(unit):
    for text in TESTS.read_text().splitlines():
        fields = text.split()
        if fields and not text.startswith("#") and fields[1] == "sim" and fields[0].startswith(unit + "_"):
            return fields[0]
    return "-"


def main():
    count = int(sys.argv[1])
    kind = sys.argv[2]
    if kind not in ("control", "data", "any"):
        sys.exit("KIND must be control, data or any")
    units = set(sys.argv[3:])
    drawn, last_id = existing()
    pool = [row for row in candidates(units, kind) if row not in drawn]

    # The random stream comes from the committed seed, so a draw can be repeated.
    seed = SEED.read_text().strip()
    stream = (
        f"openssl enc -aes-256-ctr -pass pass:'{seed}' -nosalt -pbkdf2 </dev/zero 2>/dev/null"
    )
    picked = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<({stream})"],
        input="\n".join(pool) + "\n",
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()

    with TABLE.open("a") as table:
        for row in picked:
            file_name, number = row.rsplit(":", 1)
            text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
            code = text.split("//")[0].rstrip()
            usable = [op for op in OPERATORS if re.search(op[1], code)]
            name, pattern, replacement = usable[int(number) % len(usable)]
            mutated = re.sub(pattern, replacement, code, count=1)
            unit = pathlib.Path(file_name).parent.name
            kind = kind_of(code)
            last_id += 1
            table.write(
                "\t".join(
                    [f"m{last_id:03d}", unit, file_name, number, kind, code.strip(),
                     mutated.strip(), default_test(unit), "drawn"]
                )
                + "\n"
            )
            print(f"m{last_id:03d} {file_name}:{number} {name}")


if __name__ == "__main__":
    main()
