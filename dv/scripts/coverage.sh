#!/usr/bin/env bash
# ============================================================================
# coverage.sh : line, branch and cover point report of make test
# ============================================================================
# make test builds every simulator with coverage and leaves one data file per
# run in $BUILD/coverage/data. This script only merges them, so it must run
# after make test in the same build folder.
set -uo pipefail
build=${BUILD:-build}
data=$build/coverage/data
jobs_list=$build/logs/jobs.txt
known=dv/known_issues.txt
line_goal=90
branch_goal=90
command -v verilator_coverage >/dev/null || { echo "coverage: verilator_coverage is missing"; exit 1; }

# Every run of make test must have left its data. A failed run writes none,
# so a test listed as failing in the known issues is reported and left out.
[ -s "$jobs_list" ] || { echo "coverage: $jobs_list is missing, run make test first"; exit 1; }
missing=0
while read -r name _ log _; do
  file=$data/$(basename "$log" .log).dat
  if [ ! -s "$file" ]; then
    if grep -q -e "^test:$name " -e "^test:${name##*/} " "$known"; then
      echo "coverage: no data from $name, a failing test listed in $known, not counted"
    else
      echo "coverage: no data from $name ($file)"
      missing=$((missing + 1))
    fi
  fi
done <"$jobs_list"
[ "$missing" -eq 0 ] || { echo "coverage: $missing runs left no data, so no figure is reported"; exit 1; }

# Merge
verilator_coverage -write "$build/coverage/merged.dat" "$data"/*.dat ||
  { echo "coverage: merge failed"; exit 1; }
verilator_coverage -write-info "$build/coverage/coverage.info" "$build/coverage/merged.dat" >/dev/null ||
  { echo "coverage: lcov export failed"; exit 1; }

# Report: RTL lines and branches, and every cover point
python3 - "$build/coverage/merged.dat" "$known" "$line_goal" "$branch_goal" <<'PY'
import collections, re, sys

merged, known, line_goal, branch_goal = sys.argv[1], sys.argv[2], float(sys.argv[3]), float(sys.argv[4])
lines = collections.defaultdict(int)
branches = collections.defaultdict(int)
covers = collections.defaultdict(int)
for row in open(merged):
    match = re.match(r"C '(.*)' (\d+)$", row.rstrip('\n'))
    if not match:
        continue
    point = dict(field.split('\x02', 1) for field in match.group(1).split('\x01') if '\x02' in field)
    hits = int(match.group(2))
    name, kind = point.get('f', ''), point.get('t', '')

    # cover points, merged over instances and builds
    if kind == 'user':
        label = point.get('o', 'cover')
        if label == 'cover':
            label = '%s_%s' % (re.sub(r'\.s?v$', '', name.split('/')[-1]), point.get('l'))
        covers[(label, name, point.get('l'))] += hits
        continue

    # RTL only; everything else is waived in dv/coverage_waivers.txt
    if not name.startswith('rtl/') or kind not in ('line', 'branch'):
        continue
    span = []
    for part in point.get('S', point.get('l', '')).split(','):
        first, _, last = part.partition('-')
        if first.isdigit():
            span.extend(range(int(first), int(last or first) + 1))
    for number in span:
        lines[(name, number)] += hits
    if kind == 'branch':
        branches[(name, point.get('l'), point.get('n'), point.get('o'))] += hits

# per file
files = sorted({key[0] for key in lines})
print('%-44s %15s %15s' % ('file', 'lines', 'branches'))
for name in files:
    line_points = [hits for key, hits in lines.items() if key[0] == name]
    branch_points = [hits for key, hits in branches.items() if key[0] == name]
    print('%-44s %7d/%-7d %7d/%-7d' % (name, sum(1 for h in line_points if h), len(line_points),
                                        sum(1 for h in branch_points if h), len(branch_points)))

line_hit = sum(1 for h in lines.values() if h)
branch_hit = sum(1 for h in branches.values() if h)
if not lines or not branches:
    print('coverage: no RTL line or branch found')
    sys.exit(1)
line_pct = 100.0 * line_hit / len(lines)
branch_pct = 100.0 * branch_hit / len(branches)

# cover points: one that was never hit needs a check:cover_<name> line
listed = set()
for row in open(known):
    match = re.match(r'check:cover_(\S+)\s', row)
    if match:
        listed.add(match.group(1))
cover_fail = 0
for (label, name, number), hits in sorted(covers.items()):
    if hits:
        verdict = 'HIT'
    elif re.sub(r'^cover_', '', label) in listed:
        verdict = 'KNOWN'
    else:
        verdict = 'MISSED'
        cover_fail += 1
    print('COVER %-6s %-40s %10d  %s:%s' % (verdict, label, hits, name, number))

print('COVERAGE lines %.1f%% (%d/%d), branches %.1f%% (%d/%d), cover points %d/%d hit' % (
    line_pct, line_hit, len(lines), branch_pct, branch_hit, len(branches),
    sum(1 for h in covers.values() if h), len(covers)))
ok = True
if line_pct < line_goal:
    print('coverage: lines below %.0f%%' % line_goal); ok = False
if branch_pct < branch_goal:
    print('coverage: branches below %.0f%%' % branch_goal); ok = False
if not covers:
    print('coverage: no cover point found'); ok = False
if cover_fail:
    print('coverage: %d cover points never hit and not listed in %s' % (cover_fail, known)); ok = False
sys.exit(0 if ok else 1)
PY
