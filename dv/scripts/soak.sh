#!/usr/bin/env bash
# ============================================================================
# soak.sh : mixed-fault soak over several seeds
# ============================================================================
# Usage: soak.sh [seed...]; SOAK_SEEDS and SOAK_REQUESTS override the defaults.
set -uo pipefail

build=${BUILD:-build}
export BUILD=$build
jobs=${JOBS:-2}
seeds=${*:-${SOAK_SEEDS:-1 2 3 4 5 6 7 8}}
requests=${SOAK_REQUESTS:-3000}
dir=$build/soak/default
logs=$build/soak/logs
source dv/scripts/vflags.sh

# One build of the default top level, without coverage
mkdir -p "$dir" "$logs"
vmake_for top/default
if ! verilator "${vflags[@]}" "${vmake[@]}" -f rtl/scd_default.f -f dv/tb/files.f --top-module scd_tb \
  -Mdir "$dir" -o sim >"$dir/build.log" 2>&1; then
  echo "FAIL soak build (see $dir/build.log)"
  echo "0 passed, 1 failed"
  exit 1
fi

run_seed() {
  local seed=$1 log=$logs/soak_long_$1.log
  timeout 7200 "$dir/sim" "${run_flags[@]}" +test=soak_long +seed="$seed" +soak_requests="$requests" >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^TEST .* PASS" "$log" && ! grep -q "FAIL" "$log"; then
    echo "PASS soak_long seed $seed"
  else
    echo "FAIL soak_long seed $seed (exit $rc, see $log)"
  fi
  grep "^SOAK" "$log" || true
}
export -f run_seed
export dir logs requests run_flags_str="${run_flags[*]}"

results=$logs/results.txt
printf '%s\n' $seeds | xargs -P "$jobs" -I{} bash -c 'run_flags=($run_flags_str); run_seed {}' | tee "$results"
passed=$(grep -c "^PASS" "$results")
failed=$(grep -c "^FAIL" "$results")
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
