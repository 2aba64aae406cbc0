#!/usr/bin/env bash
# Runs every task of every .sby file in dv/formal from the repository root, each in
# its own work folder under build/formal (or the folder given as the first argument).
# A task passes only when sby ends with DONE (PASS); FAIL, UNKNOWN, ERROR or a time-out
# (FORMAL_TIMEOUT seconds per task, default 600) fail the run with exit status 1.
set -u
cd "$(dirname "$0")/../.."
out=${1:-build/formal}
limit=${FORMAL_TIMEOUT:-600}
export TMPDIR=/tmp
mkdir -p "$out"
status=0
for sby in dv/formal/*.sby; do
  name=$(basename "$sby" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^#/d;/^$/d;p}' "$sby")
  for task in $tasks; do
    start=$SECONDS
    log="$out/${name}_${task}.log"
    timeout "$limit" sby -f -d "$out/${name}_${task}" "$sby" "$task" >"$log" 2>&1
    rc=$?
    result=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -c7-)
    if [ $rc -eq 0 ] && [ "$result" = "PASS" ]; then
      verdict=PASS
    else
      verdict="FAIL (${result:-no result}, rc $rc)"
      status=1
    fi
    printf '%-20s %-8s %-28s %4ds\n' "$name" "$task" "$verdict" $((SECONDS - start))
  done
done
exit $status
