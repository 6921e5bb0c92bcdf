#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# prove.sh : equivalence proof of one mutant against its original file
# ---------------------------------------------------------------------------
# Usage: prove.sh ID. The mutant's row of table.csv gives the file, line, old
# and new text. ID.eqy.in beside this script gives an eqy proof, ID.sby.in
# a SymbiYosys proof whose tasks read gold.v and gate.v, or ID.ys.in a proof
# by the Yosys equivalence passes.
set -euo pipefail
id=$1
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
work=$root/build/mutants/equiv/$id
rm -rf "$work"
mkdir -p "$work"
python3 - "$root" "$id" "$work" <<'PY'
import csv, sys
root, mutant, work = sys.argv[1:]
row = next(r for r in csv.DictReader(open(f"{root}/dv/mutants/table.csv")) if r["id"] == mutant)
lines = open(f"{root}/{row['file']}").read().split("\n")
number = int(row["line"]) - 1
assert row["old"] in lines[number], "line changed"
open(f"{work}/gold.v", "w").write("\n".join(lines))
lines[number] = lines[number].replace(row["old"], row["new"])
open(f"{work}/gate.v", "w").write("\n".join(lines))
PY

# eqy proof
if [ -f "$here/$id.eqy.in" ]; then
  sed -e "s#@ROOT@#$root#g" -e "s#@WORK@#$work#g" "$here/$id.eqy.in" > "$work/$id.eqy"
  cd "$work"
  eqy -j "$(nproc)" -f "$id.eqy" > eqy.log 2>&1 || { tail -n 20 eqy.log >&2; exit 1; }
  grep -q "DONE (PASS" eqy.log
  echo "$id: equivalent"
  exit 0
fi

# SymbiYosys proof
# Every task must end in PASS, so a failed, unknown or missing task fails.
if [ -f "$here/$id.sby.in" ]; then
  sed -e "s#@ROOT@#$root#g" -e "s#@WORK@#$work#g" "$here/$id.sby.in" > "$work/$id.sby"
  cd "$work"
  sby -f "$id.sby" > sby.log 2>&1 || { grep "DONE\|summary" sby.log | tail -n 20 >&2; exit 1; }
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$id.sby" | grep -c '^[a-z]')
  passed=$(grep -c "DONE (PASS, rc=0)" sby.log || true)
  [ "$tasks" -gt 0 ] && [ "$passed" -eq "$tasks" ] || { echo "$id: $passed of $tasks tasks passed" >&2; exit 1; }
  echo "$id: equivalent"
  exit 0
fi

# Yosys equivalence passes, for a mutant whose changed wire differs while
# every register and output stays equal; ID.blacklist beside this script
# names the wires left out of the matching
if [ -f "$here/$id.ys.in" ]; then
  sed -e "s#@ROOT@#$root#g" -e "s#@WORK@#$work#g" "$here/$id.ys.in" > "$work/$id.ys"
  cp "$here/$id.blacklist" "$work/blacklist.txt"
  cd "$work"
  yosys -q -l yosys.log "$id.ys" > /dev/null 2>&1 || { tail -n 20 yosys.log >&2; exit 1; }
  grep -q "Found 0 unproven" yosys.log || grep -q "Equivalence successfully proven" yosys.log || \
    { echo "$id: equivalence not shown" >&2; exit 1; }
  echo "$id: equivalent"
  exit 0
fi

echo "$id: no proof file beside $0" >&2
exit 1
