#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run the listed make test targets and summarize
# ============================================================================
# Usage: scripts/run_tests.sh TARGET...
# Targets named in dv/known_failures.txt still run; their failure is reported
# as a known issue and does not fail the run.

set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build/logs"
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
pass=0
fail=0
xfail=0
failed=""
for target in "$@"; do
    log="$build/logs/$target.log"
    start=$(date +%s)
    if make --no-print-directory "$target" > "$log" 2>&1; then
        status=PASS
        pass=$((pass + 1))
    elif echo "$known" | grep -qx "$target"; then
        status=KNOWN-FAIL
        xfail=$((xfail + 1))
    else
        status=FAIL
        fail=$((fail + 1))
        failed="$failed $target"
    fi
    printf '%-12s %-40s %4ss\n' "$status" "$target" "$(( $(date +%s) - start ))"
    if [ "$status" != PASS ]; then
        tail -15 "$log" | sed 's/^/    /'
    fi
done
[ -n "$failed" ] && echo "failed:$failed"
echo "known failures (listed in README, not counted): $xfail"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
