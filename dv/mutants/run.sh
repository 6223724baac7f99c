#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# These are deliberate test bugs. Each runs in its own copy of rtl/ and dv/,
# built and run with the flags of the unit tests.
# Usage: run.sh [ID...]. Given ids, only those rows run.
set -uo pipefail
table=dv/mutants/mutants.tsv
export BUILD=${BUILD:-build}
build=$BUILD/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$build"
source dv/scripts/vflags.sh

run_one() {
  local id file line old new test
  IFS=$'\t' read -r id file line old new test < <(sed -n "${1}p" "$rows")
  if grep -q "^waived:$id " dv/known_issues.txt 2>/dev/null; then
    echo "WAIVED $id $file:$line"
    return
  fi
  if grep -q "^equivalent:$id " dv/known_issues.txt 2>/dev/null; then
    local TIMEFORMAT="$id equiv %R %U %S"
    if { time BUILD=$build JOBS=2 bash dv/mutants/equiv.sh "$id" >/dev/null 2>&1; } 2>>"$times"; then
      echo "EQUIVALENT $id $file:$line"
    else
      echo "NOTPROVED $id $file:$line"
    fi
    return
  fi
  local copy=$build/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv sw "$copy"/
  if ! python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new" "$copy/$file"; then
    echo "GONE $id $file:$line (line changed)"
    return
  fi
  local unit=${test#unit/}
  vmake_for "$test"
  local TIMEFORMAT="$id build %R %U %S"
  if ! { time (cd "$copy" && verilator "${vflags[@]}" "${vmake[@]}" "${vcover[@]}" "$cover_vlt" \
    -f "dv/unit/$unit/files.f" --top-module "tb_$unit" -Mdir obj -o sim >build.log 2>&1); } 2>>"$times"; then
    echo "NOBUILD $id $file:$line"
    return
  fi
  # One failure kills the row, so the run stops at the testbench's first error
  TIMEFORMAT="$id run %R %U %S"
  local status=0
  { time (cd "$copy" && timeout 600 obj/sim "${run_flags[@]}" +seed=1 +first_error_fatal >run.log 2>&1); } 2>>"$times" ||
    status=$?
  # The wall-clock limit is no kill
  if [ "$status" -eq 124 ]; then
    echo "TIMEOUT $id $file:$line $test"
  elif [ "$status" -eq 0 ] && grep -q "^TEST .* PASS" "$copy/run.log"; then
    echo "SURVIVED $id $file:$line $test"
  else
    echo "KILLED $id $file:$line $test"
  fi
  rm -rf "$copy/obj"
}
export -f run_one
# The first mutant of every unit goes first, so that the later copies of a
# unit find its unchanged objects in the compiler cache when make test has
# not filled it. The coverage flags and waivers are those of make test.
cover_vlt=$(realpath -m "$build/waivers.vlt")
bash dv/scripts/waivers.sh "$cover_vlt" || { echo "run.sh: coverage waivers failed"; exit 1; }
rows=$build/rows.tsv
grep -v '^#' "$table" | tail -n +2 |
  awk -F '\t' '{ print seen[$6]++ "\t" NR "\t" $0 }' | sort -n -k1,1 -k2,2 | cut -f 3- >"$rows"
if [ $# -gt 0 ]; then
  grep -P "^($(IFS='|'; echo "$*"))\t" "$rows" >"$rows.pick"
  mv "$rows.pick" "$rows"
  [ "$(wc -l <"$rows")" -eq $# ] || { echo "run.sh: not every id is in $table"; exit 1; }
fi
times=$build/times.txt
: >"$times"
export build rows times cover_vlt

# A row whose other groups are cached builds and runs on one core for the
# most part, so as many rows run at once as there are jobs.
seq 1 "$(wc -l <"$rows")" |
  xargs -P "$jobs" -I{} bash -c 'source dv/scripts/vflags.sh; run_one {}' |
  sort | tee "$build/results.txt"

awk '{ cpu[$2] += $4 + $5 } END { for (kind in cpu) printf "time %s: %.0f s of CPU\n", kind, cpu[kind] }' "$times"

killed=$(grep -c '^KILLED' "$build/results.txt")
survived=$(grep -c '^SURVIVED' "$build/results.txt")
waived=$(grep -c '^WAIVED' "$build/results.txt")
equivalent=$(grep -c '^EQUIVALENT' "$build/results.txt")
other=$(grep -c -v -E '^(KILLED|SURVIVED|WAIVED|EQUIVALENT)' "$build/results.txt")
echo "mutants: $killed killed, $survived survived, $equivalent proved equivalent, $waived waived, $other not run"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
