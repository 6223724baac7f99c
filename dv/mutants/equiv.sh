#!/usr/bin/env bash
# ============================================================================
# equiv.sh : prove a surviving mutant equivalent with eqy or Yosys
# ============================================================================
# Usage: equiv.sh ID. The module, top and parameters come from equiv/ID.eqy,
# whose gate section reads @GATE@, the mutated copy made here. Where
# equiv/ID.ys exists it runs instead, a Yosys equiv_induct script that must
# end in equiv_status -assert.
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

# The eqy sat strategy has passed a changed register update, so a row whose
# fault touches register updates is proved with equiv_induct instead
if [ -f "dv/mutants/equiv/$id.ys" ]; then
  sed -e "s|@GATE@|$work/gate.v|" -e "s|@ROOT@|$PWD|g" "dv/mutants/equiv/$id.ys" >"$work/$id.ys"
  if yosys -s "$work/$id.ys" >"$work/yosys.log" 2>&1; then
    echo "EQUIVALENT $id $file:$line"
    exit 0
  fi
  echo "NOT PROVED $id $file:$line (see $work/yosys.log)"
  exit 1
fi

sed -e "s|@GATE@|$work/gate.v|" -e "s|@ROOT@|$PWD|g" "dv/mutants/equiv/$id.eqy" >"$work/$id.eqy"
eqy -j "${JOBS:-$(nproc)}" -f "$work/$id.eqy" -d "$work/run" >"$work/eqy.log" 2>&1 || true
if grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "EQUIVALENT $id $file:$line"
else
  echo "NOT PROVED $id $file:$line (see $work/eqy.log)"
  exit 1
fi
