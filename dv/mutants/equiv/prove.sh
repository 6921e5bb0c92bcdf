#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# prove.sh : equivalence proof of one mutant against its original file
# ---------------------------------------------------------------------------
# Usage: prove.sh ID. The mutant's row of table.csv gives the file, line, old
# and new text; ID.eqy.in beside this script gives the proof.
set -euo pipefail
id=$1
root=$(cd "$(dirname "$0")/../../.." && pwd)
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
sed -e "s#@ROOT@#$root#g" -e "s#@WORK@#$work#g" "$root/dv/mutants/equiv/$id.eqy.in" > "$work/$id.eqy"
cd "$work"
eqy -j "$(nproc)" -f "$id.eqy" > eqy.log 2>&1 || { tail -n 20 eqy.log >&2; exit 1; }
grep -q "DONE (PASS" eqy.log
echo "$id: equivalent"
