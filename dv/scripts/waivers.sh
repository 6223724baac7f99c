#!/usr/bin/env bash
# ============================================================================
# waivers.sh : coverage waivers as a Verilator configuration file
# ============================================================================
# Usage: waivers.sh OUT.vlt. Reads dv/coverage_waivers.txt.
set -euo pipefail
out=$1
mkdir -p "$(dirname "$out")"
python3 - dv/coverage_waivers.txt "$out" <<'PY'
import glob, re, sys

source, out = sys.argv[1], sys.argv[2]
rows = ['`verilator_config']
bad = 0
for number, text in enumerate(open(source), 1):
    text = text.strip()
    if not text or text.startswith('#'):
        continue
    where = '%s:%d' % (source, number)
    match = re.match(r'(\S+)\s+(file|function\s+\S+|line\s+"[^"]*")\s+(\S.*)$', text)
    if not match:
        print('%s: expected a file pattern, a scope and a reason' % where); bad += 1; continue
    pattern, scope = match.group(1), match.group(2).split(None, 1)[0]
    fields = [pattern, scope, match.group(2).split(None, 1)[-1].strip('"'), match.group(3)]

    # whole files
    if scope == 'file':
        rows.append('coverage_off -file "%s"' % pattern)
        continue

    # one function or one line of one RTL file
    files = glob.glob(pattern)
    if len(files) != 1:
        print('%s: %s names %d files' % (where, pattern, len(files))); bad += 1; continue
    body = open(files[0]).read().split('\n')
    spans = []
    if scope == 'function':
        start = None
        for index, line in enumerate(body, 1):
            if start is None and re.match(r'\s*function\b.*\b%s\s*[;(]' % re.escape(fields[2]), line):
                start = index
            elif start is not None and re.match(r'\s*endfunction\b', line):
                spans.append((start, index))
                start = None
    elif scope == 'line':
        spans = [(index, index) for index, line in enumerate(body, 1) if line.strip() == fields[2].strip()]
    else:
        print('%s: unknown scope %s' % (where, scope)); bad += 1; continue
    if len(spans) != 1:
        print('%s: %s %s matches %d places in %s' % (where, scope, fields[2], len(spans), files[0]))
        bad += 1
        continue
    first, last = spans[0]
    rows.append('coverage_off -file "%s" -lines %d-%d' % (files[0], first, last))

if bad:
    sys.exit(1)
open(out, 'w').write('\n'.join(rows) + '\n')
PY
