#!/usr/bin/env bash
# Usage: mutants_miter.sh ID [OUTROOT]
# Proves one surviving mutant equivalent to the product over the whole module:
# the product and the faulty copy run side by side from one reset on the same
# inputs, every output is compared, and abc pdr proves it for all depths. Use
# it where a mutant's register differs only before it is first loaded, which
# the partitions of mutants_eqy.sh cannot see.
set -euo pipefail

id=$1
outroot=${2:-build/mutants_miter}
table=${MUTANT_TABLE:-mutants/table.tsv}
root=$(pwd)

row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[[ -n $row ]] || { echo "$id ERROR no such row in $table"; exit 1; }
IFS=$'\t' read -r _ _ file line _ old new _ _ <<<"$row"

work=$outroot/$id
rm -rf "$work"
mkdir -p "$work"
top=$(basename "$file" .v)
sed "s/^module $top\\b/module ${top}_gold/" "$file" >"$work/gold.v"
sed "s/^module $top\\b/module ${top}_gate/" "$file" >"$work/gate.v"
OLD=$old NEW=$new LINE=$line perl -i -pe '
  if ($. == $ENV{LINE}) {
    my $at = index($_, $ENV{OLD});
    if ($at < 0) { $missing = 1 } else { substr($_, $at, length $ENV{OLD}) = $ENV{NEW} }
  }
  END { exit 3 if $missing }' "$work/gate.v"

# Miter over the module's ports: outputs are compared from the first cycle
# after the reset that starts both copies. Flops without reset start at zero
# in both, as one chip would start them alike.
python3 - "$work/gold.v" "$top" >"$work/miter.sv" <<'EOF'
import re, sys
text = open(sys.argv[1]).read()
top = sys.argv[2]
head = text[text.index("module " + top + "_gold"):]
if re.match(r"module \w+\s*#", head):
    depth = 0
    for at, char in enumerate(head):
        depth += (char == "(") - (char == ")")
        if char == ")" and depth == 0:
            head = head[at + 1:]
            break
head = head[head.index("("):head.index(");")]
ports = re.findall(r"(input|output)\s+(?:wire|reg)\s*(\[[^\]]+\])?\s*(\w+)", head)
print("module miter (")
print(",\n".join("    input wire %s %s" % (w, n) for d, w, n in ports if d == "input"))
print(");")
for side in ("gold", "gate"):
    for d, w, n in ports:
        if d == "output":
            print("  wire %s %s_%s;" % (w, side, n))
    links = ", ".join(".%s(%s)" % (n, n if d == "input" else side + "_" + n) for d, w, n in ports)
    print("  %s_%s u_%s (%s);" % (top, side, side, links))
print("  reg started = 1'b0;")
print("  always @(posedge clk) started <= 1'b1;")
print("  always @(*) if (!started) assume (!rst_n);")
for d, w, n in ports:
    if d == "output":
        print("  always @(*) if (started) assert (gold_%s == gate_%s);" % (n, n))
print("endmodule")
EOF

cells=$(ls "$root"/rtl/common/*.v | tr '\n' ' ')
cat >"$work/$id.sby" <<EOF
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -I$root/rtl/include $cells gold.v gate.v
read_verilog -formal miter.sv
prep -top miter
memory_map
async2sync
zinit -all

[files]
gold.v
gate.v
miter.sv
EOF

cd "$work"
if timeout "${MITER_TIMEOUT:-1800}" sby -f "$id.sby" >sby.log 2>&1; then
  echo "$id EQUIVALENT"
else
  echo "$id NOT PROVED (see $work/sby.log)"
  exit 1
fi
