#!/usr/bin/env bash
# ============================================================================
# equiv.sh : prove a surviving mutant equivalent with Yosys
# ============================================================================
# Usage: equiv.sh ID. equiv/ID.ys reads the module with @GATE@, the mutated
# copy made here, matches gold and gate by name with equiv_make, and must
# end in equiv_status -assert. The eqy sat strategy is not used, because it
# passed a changed register update that equiv_induct reports.
set -euo pipefail
id=$1
table=dv/mutants/mutants.tsv
work=${BUILD:-build}/equiv/$id
rm -rf "$work"
mkdir -p "$work"
work=$(cd "$work" && pwd)
IFS=$'\t' read -r _ file line old new _ < <(grep -P "^$id\t" "$table")
python3 dv/mutants/apply.py "$file" "$line" "$old" "$new" "$work/gate.v" ||
  { echo "GONE $id $file:$line (line changed)"; exit 1; }

sed -e "s|@GATE@|$work/gate.v|" -e "s|@ROOT@|$PWD|g" "dv/mutants/equiv/$id.ys" >"$work/$id.ys"
if yosys -s "$work/$id.ys" >"$work/yosys.log" 2>&1; then
  echo "EQUIVALENT $id $file:$line"
else
  echo "NOT PROVED $id $file:$line (see $work/yosys.log)"
  exit 1
fi
