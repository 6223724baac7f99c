#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build and run unit and top-level tests
# ============================================================================
# Usage: run_tests.sh all|unit|top|long [test]. The long tests, measurements
# outside CI, run over every seed of their list; a test name keeps only its
# lines.
set -uo pipefail

scope=${1:-all}
only=${2:-}
build=${BUILD:-build}
export BUILD=$build
jobs=${JOBS:-$(nproc)}
known=dv/known_issues.txt
top_list=dv/tests/cases/top_tests.txt
[ "$scope" = long ] && top_list=dv/tests/cases/long_tests.txt
run_limit=900
[ "$scope" = long ] && run_limit=7200
source dv/scripts/vflags.sh

mkdir -p "$build/logs"
results=$build/logs/results.txt
times=$build/logs/times.txt
: >"$results"
: >"$times"

# Build one simulator; a build error is a failed test
build_sim() {
  local name=$1 dir=$2
  shift 2
  mkdir -p "$dir"
  vmake_for "$name"
  local TIMEFORMAT="$name build %R %U %S"
  if ! { time build_steps "$name" "$dir" "$@" >"$dir/build.log" 2>&1; } 2>>"$times"; then
    echo "FAIL $name (build error, see $dir/build.log)" >>"$results"
  fi
}

# The top-level testbench is built in three steps, so that its test
# sequences can be moved into compile groups of their own at -O0 before make
build_steps() {
  local name=$1 dir=$2
  shift 2
  case $name in
    top/*)
      local flags=() flag
      for flag in "${vflags[@]}"; do
        if [ "$flag" = --binary ]; then flags+=(--main --exe); else flags+=("$flag"); fi
      done
      verilator "${flags[@]}" "${vcover[@]}" "$cover_vlt" "$@" -Mdir "$dir" -o sim &&
        python3 dv/scripts/test_groups.py "$dir" Vscd_tb scd_tb 4 &&
        make -C "$dir" -f Vscd_tb.mk -j 2 ${vmake[1]}
      ;;
    *)
      verilator "${vflags[@]}" "${vmake[@]}" "${vcover[@]}" "$cover_vlt" "$@" -Mdir "$dir" -o sim
      ;;
  esac
}

# Run one test; the simulator's last line decides
run_sim() {
  local name=$1 sim=$2 log=$3
  shift 3
  if [ ! -x "$sim" ]; then
    return
  fi
  local TIMEFORMAT="$name run %R %U %S"
  local data=$cover_data/$(basename "$log" .log).dat
  { time timeout "$run_limit" "$sim" "${run_flags[@]}" "$@" +verilator+coverage+file+"$data" >"$log" 2>&1; } 2>>"$times"
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^TEST .* PASS" "$log" && ! grep -q "FAIL" "$log"; then
    echo "PASS $name" >>"$results"
  else
    echo "FAIL $name (exit $rc, see $log)" >>"$results"
  fi
}
export -f build_sim build_steps run_sim
export results times run_limit

# Coverage data of every run, merged by make coverage
cover_vlt=$build/coverage/waivers.vlt
cover_data=$build/coverage/data
[ "$scope" = long ] && cover_data=$build/coverage/long
rm -rf "$cover_data"
mkdir -p "$cover_data"
if ! bash dv/scripts/waivers.sh "$cover_vlt"; then
  echo "FAIL coverage waivers (see dv/coverage_waivers.txt)"
  exit 1
fi
export cover_vlt cover_data

# Build list: name, folder, verilator arguments
builds=$build/logs/builds.txt
jobs_list=$build/logs/jobs.txt
: >"$builds"
: >"$jobs_list"
# The runs start with the long unit tests and the top-level list, so that
# the last runs to finish are short ones
long_units="scrub sched bank"
unit_jobs=$build/logs/unit_jobs.txt
: >"$unit_jobs"
if [ "$scope" = all ] || [ "$scope" = unit ]; then
  for f in dv/unit/*/files.f; do
    unit=$(basename "$(dirname "$f")")
    dir=$build/unit/$unit
    echo "unit/$unit $dir -f $f --top-module tb_$unit" >>"$builds"
    echo "unit/$unit $dir/sim $build/logs/unit_$unit.log +seed=1" >>"$unit_jobs"
  done
  for unit in $long_units; do
    grep "^unit/$unit " "$unit_jobs" >>"$jobs_list"
  done
  grep -v -E "^unit/(${long_units// /|}) " "$unit_jobs" >"$unit_jobs.rest"
  mv "$unit_jobs.rest" "$unit_jobs"
fi
if [ "$scope" = all ] || [ "$scope" = top ] || [ "$scope" = long ]; then
  # Runs in list order, which puts the longest first. Columns after the
  # seed are plusargs of the run.
  top_jobs=$build/logs/top_jobs.txt
  grep -v '^#' "$top_list" | while read -r test builds_of seed plusargs; do
    [ -z "$test" ] && continue
    [ -n "$only" ] && [ "$test" != "$only" ] && continue
    for b in default minimal; do
      case ",$builds_of," in *",$b,"*) ;; *) continue ;; esac
      if [ "$scope" = long ]; then
        echo "top/$b/$test/$seed $build/top/$b/sim $build/logs/top_${b}_${test}_$seed.log +test=$test +seed=$seed${plusargs:+ $plusargs}"
      else
        echo "top/$b/$test $build/top/$b/sim $build/logs/top_${b}_$test.log +test=$test +seed=$seed${plusargs:+ $plusargs}"
      fi
    done
  done >"$top_jobs"
  if [ ! -s "$top_jobs" ]; then
    echo "no test ${only:-of $top_list} in $top_list"
    echo "0 passed, 1 failed"
    exit 1
  fi
  cat "$top_jobs" >>"$jobs_list"

  # Only the builds that a listed test runs on
  for b in default minimal; do
    if grep -q "^top/$b/" "$top_jobs"; then
      echo "top/$b $build/top/$b -f rtl/scd_$b.f -f dv/tb/files.f --top-module scd_tb" >>"$builds"
    fi
  done
fi

cat "$unit_jobs" >>"$jobs_list"

# Build everything in parallel, the slow top-level builds first. Each build
# compiles with two jobs of its own, and as many builds run at once as there
# are jobs, because Verilator's own pass and the largest compile group of a
# build use one core.
sort "$builds" | xargs -P "$jobs" -L 1 bash -c \
  'source dv/scripts/vflags.sh; name=$1; dir=$2; shift 2; build_sim "$name" "$dir" "$@"' _

# Run everything in parallel; a simulator that did not build was reported
xargs -P "$jobs" -L 1 bash -c 'source dv/scripts/vflags.sh; run_sim "$@"' _ <"$jobs_list"

# CPU time of the builds and the runs
awk '{ cpu[$2] += $4 + $5 } END { for (kind in cpu) printf "time %s: %.0f s of CPU\n", kind, cpu[kind] }' "$times"

# Targets and soak summaries printed by the tests
grep -h -e "^TARGET" -e "^SOAK" "$build"/logs/*.log 2>/dev/null | sort -u

# Known issues: listed tests that fail do not fail the run
passed=0
failed=0
listed=0
while read -r verdict name rest; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name"
  elif grep -q -e "^test:$name " -e "^test:${name##*/} " "$known" 2>/dev/null; then
    listed=$((listed + 1))
    echo "KNOWN $name $rest (listed in $known)"
  else
    failed=$((failed + 1))
    echo "FAIL $name $rest"
  fi
done < <(sort "$results")

echo "known issues: $listed listed tests failed"
if [ $((passed + failed + listed)) -eq 0 ]; then
  echo "no test ran"
  failed=1
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
