#!/usr/bin/env bash
# ============================================================================
# coverage.sh : line and branch coverage of the RTL over the test suite
# ============================================================================
# Builds every unit testbench and the default top-level build with Verilator
# line coverage, runs the test lists, and reports the RTL's covered share.
set -uo pipefail
build=${BUILD:-build}/coverage
jobs=${JOBS:-$(nproc)}
source dv/scripts/vflags.sh
mkdir -p "$build/data"
command -v verilator_coverage >/dev/null || { echo "coverage: verilator_coverage is missing"; exit 1; }

# builds
{
  for f in dv/unit/*/files.f; do
    unit=$(basename "$(dirname "$f")")
    echo "unit_$unit -f $f --top-module tb_$unit"
  done
  echo "top_default -f rtl/scd_default.f -f dv/tb/files.f --top-module scd_tb"
} >"$build/builds.txt"
sort -r "$build/builds.txt" | xargs -P $(((jobs + 1) / 2)) -L 1 bash -c '
  source dv/scripts/vflags.sh
  name=$1; shift
  verilator "${vflags[@]}" "${vmake[@]}" --coverage-line "$@" -Mdir '"$build"'/$name -o sim \
    >'"$build"'/$name.log 2>&1 || echo "FAIL build $name"' _ | tee "$build/build_failures.txt"

# runs: every unit test and every default-build top-level test
{
  for f in dv/unit/*/files.f; do
    unit=$(basename "$(dirname "$f")")
    echo "unit_$unit unit_$unit +seed=1"
  done
  grep -v '^#' dv/tests/cases/top_tests.txt | while read -r test builds seed; do
    case ",$builds," in *",default,"*) echo "top_default top_$test +test=$test +seed=$seed" ;; esac
  done
} >"$build/runs.txt"
xargs -P "$jobs" -L 1 bash -c '
  source dv/scripts/vflags.sh
  sim=$1; name=$2; shift 2
  [ -x '"$build"'/$sim/sim ] || { echo "FAIL run $name (no simulator)"; exit 0; }
  timeout 1800 '"$build"'/$sim/sim "${run_flags[@]}" "$@" +verilator+coverage+file+'"$build"'/data/$name.dat \
    >'"$build"'/$name.run.log 2>&1 || echo "NOTE run $name did not pass; its coverage is counted"' _ <"$build/runs.txt"

# a testbench that did not build leaves its share unmeasured
if [ -s "$build/build_failures.txt" ]; then
  echo "coverage: a build failed, so no figure is reported"
  exit 1
fi

# report: RTL files only
verilator_coverage --write-info "$build/coverage.info" "$build"/data/*.dat >/dev/null || {
  echo "coverage: merge failed"; exit 1; }
python3 - "$build/coverage.info" <<'PY'
import sys, collections
lines = collections.defaultdict(dict)
branches = collections.defaultdict(dict)
name = None
for row in open(sys.argv[1]):
    row = row.strip()
    if row.startswith('SF:'):
        name = row[3:]
    elif row.startswith('DA:') and name:
        line, hits = row[3:].split(',')[:2]
        lines[name][line] = max(lines[name].get(line, 0), int(hits))
    elif row.startswith('BRDA:') and name:
        line, block, branch, hits = row[5:].split(',')
        key = (line, block, branch)
        hits = 0 if hits == '-' else int(hits)
        branches[name][key] = max(branches[name].get(key, 0), hits)
total = [0, 0, 0, 0]
print('%-44s %14s %14s' % ('file', 'lines', 'branches'))
for f in sorted(lines):
    rel = f[f.find('rtl/'):] if 'rtl/' in f else None
    if rel is None:
        continue
    l = lines[f]; b = branches.get(f, {})
    lc = sum(1 for h in l.values() if h); bc = sum(1 for h in b.values() if h)
    total[0] += lc; total[1] += len(l); total[2] += bc; total[3] += len(b)
    print('%-44s %6d/%-6d %6d/%-6d' % (rel, lc, len(l), bc, len(b)))
if total[1] == 0:
    print('coverage: no RTL line found'); sys.exit(1)
print('COVERAGE lines %.1f%% (%d/%d), branches %.1f%% (%d/%d)' % (
    100.0 * total[0] / total[1], total[0], total[1],
    100.0 * total[2] / max(total[3], 1), total[2], total[3]))
PY
