#!/usr/bin/env bash
# ============================================================================
# run.sh : run every SymbiYosys task of dv/formal
# ============================================================================
# A task passes only when SymbiYosys reports PASS; an error, an unknown
# result or a missing tool is a failure. Tasks named full_* are the long
# ones and run only with FORMAL_FULL=1, and then alone.
set -uo pipefail
cd "$(dirname "$0")"
case ${BUILD:-build} in /*) out=$BUILD/formal ;; *) out=$(realpath -m "../../${BUILD:-build}/formal") ;; esac
mkdir -p "$out"
command -v sby >/dev/null || { echo "formal: sby is not installed"; exit 1; }

# every task, JOBS at a time; the long full_* tasks only with FORMAL_FULL=1
names=()
skipped=()
for file in *.sby; do
  proof=${file%.sby}
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$file"); do
    case $task in full_*) long=1 ;; *) long=0 ;; esac
    if [ "$long" != "${FORMAL_FULL:-0}" ]; then
      [ "$long" = 1 ] && skipped+=("${proof}_$task")
      continue
    fi
    name=${proof}_$task
    names+=("$name")
    echo "$file $task $name"
  done
done >"$out/tasks.txt"
for name in "${skipped[@]}"; do echo "SKIP formal/$name (full task, FORMAL_FULL=1 runs it)"; done
export out
xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c 'sby -f -d "$out/$3" "$1" "$2" >"$out/$3.log" 2>&1' _ <"$out/tasks.txt"

fail=0
for name in "${names[@]}"; do
  if grep -q "DONE (PASS" "$out/$name.log"; then
    echo "PASS formal/$name"
  else
    echo "FAIL formal/$name (see $out/$name.log)"
    fail=1
  fi
done
[ ${#names[@]} -gt 0 ] || { echo "formal: no task found"; exit 1; }
exit $fail
