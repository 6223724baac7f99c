#!/usr/bin/env bash
# ============================================================================
# bugs.sh : run each proof against its deliberate test bug copies
# ============================================================================
# These are deliberate test bugs. Each row of bugs.tsv is applied to its own
# copy of rtl/ and dv/, and the named proof task must fail on that copy. A
# task that passes, errors, times out or reports no failing step fails here.
# Usage: bugs.sh [ID...]. Given ids, only those rows run.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/formal/bugs.tsv
out=$(realpath -m "${BUILD:-build}/formal_bugs")
mkdir -p "$out"
command -v sby >/dev/null || { echo "formal bugs: sby is not installed"; exit 1; }

rows=$out/rows.tsv
grep -v '^#' "$table" | tail -n +2 | grep -v '^$' >"$rows"
if [ $# -gt 0 ]; then
  grep -P "^($(IFS='|'; echo "$*"))\t" "$rows" >"$rows.pick"
  mv "$rows.pick" "$rows"
  [ "$(wc -l <"$rows")" -eq $# ] || { echo "bugs.sh: not every id is in $table"; exit 1; }
fi
[ -s "$rows" ] || { echo "formal bugs: no row in $table"; exit 1; }

run_bug() {
  local id file line old new proof task copy start log step
  IFS=$'\t' read -r id file line old new proof task < <(sed -n "${1}p" "$rows")
  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy"/
  if ! python3 dv/mutants/apply.py "$file" "$line" "$old" "$new" "$copy/$file"; then
    echo "GONE $id $file:$line (line changed)"
    return
  fi
  log=$copy/sby.log
  start=$SECONDS
  (cd "$copy/dv/formal" && timeout "${FORMAL_TIMEOUT:-3600}" sby -f -d "$copy/work" "$proof.sby" "$task") >"$log" 2>&1
  step=$(grep -o -E 'summary: +failed assertion .* step [0-9]+' "$log" | head -n 1 | grep -o -E '[0-9]+$')
  if grep -q "DONE (FAIL" "$log" && [ -n "$step" ]; then
    echo "FAILS $id ${proof}_$task at step $step ($((SECONDS - start)) s)"
  else
    echo "NOTCAUGHT $id ${proof}_$task (see $log)"
  fi
}
export -f run_bug
export rows out

seq 1 "$(wc -l <"$rows")" |
  xargs -P "${JOBS:-$(nproc)}" -I{} bash -c 'run_bug {}' | sort | tee "$out/results.txt"

caught=$(grep -c '^FAILS' "$out/results.txt")
total=$(wc -l <"$rows")
echo "formal bugs: $caught of $total caught"
[ "$caught" -eq "$total" ]
