#!/usr/bin/env bash
# ============================================================================
# run.sh : run every SymbiYosys task of dv/formal
# ============================================================================
# A task passes only when SymbiYosys reports PASS; an error, an unknown
# result or a missing tool is a failure. Tasks named full_* run only with
# FORMAL_FULL=1, because they take far longer than the rest.
set -uo pipefail
cd "$(dirname "$0")"
out=$(realpath -m "../../${BUILD:-build}/formal")
mkdir -p "$out"
command -v sby >/dev/null || { echo "formal: sby is not installed"; exit 1; }

# every task, JOBS at a time
names=()
for file in *.sby; do
  proof=${file%.sby}
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$file"); do
    [[ $task == full_* && ${FORMAL_FULL:-0} != 1 ]] && continue
    name=${proof}_$task
    names+=("$name")
    echo "$file $task $name"
  done
done >"$out/tasks.txt"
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
