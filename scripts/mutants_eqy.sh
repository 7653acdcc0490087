#!/usr/bin/env bash
# Usage: mutants_eqy.sh ID [OUTROOT]
# Proves one surviving mutant equivalent to the product: the file of the row is
# read before and after the fault, as the top module of that file, by eqy.
# A row whose status says "whole module" is proved from one reset over the
# whole module, for faults that differ only before a register is first
# loaded or that later stages mask. Where the row says "with only A and B
# unmatched", every other register of the module is a cut point, so the
# engine sees A and B alone; otherwise no register is. The engine is abc pdr,
# or k-induction where the row says so. A row that names a miter of dv/formal
# is proved by SymbiYosys on that miter.
set -euo pipefail

id=$1
outroot=${2:-build/mutants_eqy}
table=${MUTANT_TABLE:-mutants/table.tsv}
root=$(pwd)

row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[[ -n $row ]] || { echo "$id ERROR no such row in $table"; exit 1; }
IFS=$'\t' read -r _ _ file line _ old new _ status <<<"$row"

work=$outroot/$id
rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gold.v"
cp "$file" "$work/gate.v"
OLD=$old NEW=$new LINE=$line perl -i -pe '
  if ($. == $ENV{LINE}) {
    my $at = index($_, $ENV{OLD});
    if ($at < 0) { $missing = 1 } else { substr($_, $at, length $ENV{OLD}) = $ENV{NEW} }
  }
  END { exit 3 if $missing }' "$work/gate.v"

# Both sides read the common cells, the macro models and the other files of the
# unit, so that a module with submodules inside can be compared too.
top=$(basename "$file" .v)
cells=$(ls "$root"/rtl/common/*.v "$root"/rtl/models/*.v "$root/$(dirname "$file")"/*.v |
  grep -v "/$(basename "$file")\$" | tr '\n' ' ')

if [[ $status == *"miter dv/formal/"* ]]; then
  # A fault that only illegal inputs reach is proved by SymbiYosys on the
  # miter of dv/formal that the row names. The miter holds the module and the
  # faulty copy, renamed with the suffix _mutant, under its own assumptions
  # on the inputs. The row gives a depth, or says unbounded.
  harness=$root/$(grep -oE 'dv/formal/[A-Za-z0-9_]+\.sv' <<<"$status" | head -1)
  sed -i -E "s/^module $top\b/module ${top}_mutant/" "$work/gate.v"
  if [[ $status == *unbounded* ]]; then
    settings='mode prove\n\n[engines]\nabc pdr'
  else
    depth=$(grep -oE 'depth [0-9]+' <<<"$status" | head -1 | cut -d' ' -f2)
    settings="mode bmc\ndepth ${depth:?no depth in the row}\n\n[engines]\nabc bmc3"
  fi
  printf '[options]\n%b\n\n[script]\nread_verilog -sv -I%s/rtl/include %s %s/gold.v %s/gate.v\nread_verilog -formal -I%s/rtl/include %s\nprep -top %s\nmemory_map\nasync2sync\nzinit -all\n' \
    "$settings" "$root" "$cells" "$(realpath "$work")" "$(realpath "$work")" "$root" "$harness" \
    "$(basename "$harness" .sv)" >"$work/$id.sby"
  cd "$work"
  if sby -f "$id.sby" >sby.log 2>&1; then
    echo "$id EQUIVALENT"
  else
    echo "$id NOT PROVED (see $work/sby.log)"
    exit 1
  fi
  exit 0
fi

# Registers that a whole-module row names as unmatched are no cut points.
read -ra free <<<"$(sed -nE 's/.*with (only )?([A-Za-z0-9_, ]+) unmatched.*/\2/p' <<<"$status" |
  sed 's/ and /, /g; s/,/ /g')"

if [[ $status == *"whole module"* ]]; then
  # A wrapper starts the module from one reset and shows its outputs from the
  # cycle after it. Flops without reset start at zero on both sides, as one
  # chip would start them alike.
  python3 - "$file" "$top" >"$work/wrapper.v" <<'PY'
import re, sys
text = open(sys.argv[1]).read()
top = sys.argv[2]
includes = re.findall(r'^\s*`include\s+"[^"]+"', text, re.M)
ports = re.findall(r"^\s*(input|output)\s+wire\s*(\[[^\]]+\])?\s*(\w+);", text, re.M)
print("// One reset, then the outputs of %s." % top)
print("module mutant_top (")
print(",\n".join("    %s" % name for _, _, name in ports))
print(");")
for line in includes:
    print("  " + line.strip())
for way, width, name in ports:
    print("  %s wire %s %s;" % (way, width, name))
for way, width, name in ports:
    if way == "output":
        print("  wire %s unit_%s;" % (width, name))
print("  reg started = 1'b0;")
print("  always @(posedge clk) started <= 1'b1;")
for way, width, name in ports:
    if way == "output":
        print("  assign %s = started ? unit_%s : {$bits(%s){1'b0}};" % (name, name, name))
print("  %s u_unit (" % top)
links = []
for way, width, name in ports:
    if name == "rst_n":
        links.append("      .rst_n(rst_n && started)")
    else:
        links.append("      .%s(%s)" % (name, name if way == "input" else "unit_" + name))
print(",\n".join(links))
print("  );")
print("endmodule")
PY
  # With cut points the RAM wrappers stay black boxes, whose pins are
  # matched, because both copies hand them the same requests.
  rams=
  [[ ${#free[@]} -eq 0 ]] || rams='blackbox hsl_ram_1p hsl_ram_1r1w\n'
  for side in gold gate; do
    printf '[%s]\nread_verilog -sv -I%s/rtl/include %s %s.v wrapper.v\n%bprep -top mutant_top\nflatten\nmemory_map\nasync2sync\nzinit -all\n\n' \
      "$side" "$root" "$cells" "$side" "$rams"
  done >"$work/$id.eqy"
  {
    echo '[match mutant_top]'
    if [[ ${#free[@]} -gt 0 ]]; then
      # Registers end in _q.
      for name in "${free[@]}"; do
        printf 'gold-nomatch u_unit.%s*\ngate-nomatch u_unit.%s*\n' "$name" "$name"
      done
      printf 'gold-match u_unit.*_q\ngold-match u_unit.u_*\n'
    fi
    printf 'gold-nomatch u_unit.*\ngold-nomatch unit_*\ngold-nomatch started\n'
    printf 'gate-nomatch u_unit.*\ngate-nomatch unit_*\ngate-nomatch started\n\n'
    if [[ ${#free[@]} -eq 0 ]]; then
      printf '[collect mutant_top]\ngroup *\n\n'
    fi
    # Bitwuzla keeps a product whole, where a SAT proof of two copies of a
    # multiplier stalls.
    if [[ $status == *k-induction* ]]; then
      printf '[strategy sby]\nuse sby\nxprop off\ndepth 10\nengine smtbmc bitwuzla\n'
    else
      printf '[strategy sby]\nuse sby\nxprop off\nengine abc pdr\n'
    fi
  } >>"$work/$id.eqy"
else
  for side in gold gate; do
    printf '[%s]\nread_verilog -sv -I%s/rtl/include %s %s.v\nprep -top %s\nmemory_map\n\n' \
      "$side" "$root" "$cells" "$side" "$top"
  done >"$work/$id.eqy"
  # The signal the faulty line assigns is no cut point, so the proof runs through it
  # to the outputs and the next registers.
  target=$(sed -E 's/^\s*(assign\s+)?([A-Za-z_][A-Za-z0-9_]*).*/\2/' <<<"$old")
  printf '[match %s]\ngold-nomatch %s*\ngate-nomatch %s*\n\n' "$top" "$target" "$target" >>"$work/$id.eqy"
  # A SAT proof of each partition comes first, because it settles a fault that
  # folds away in a few seconds, and k-induction takes what remains.
  printf '[strategy simple]\nuse sat\n\n' >>"$work/$id.eqy"
  printf '[strategy sby]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n' >>"$work/$id.eqy"
fi

cd "$work"
if eqy -f "$id.eqy" >eqy.log 2>&1; then
  echo "$id EQUIVALENT"
else
  echo "$id NOT PROVED (see $work/eqy.log)"
  exit 1
fi
