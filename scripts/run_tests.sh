#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run the listed make test targets and summarize
# ============================================================================
# Usage: scripts/run_tests.sh TARGET...
# Targets run PARALLEL at a time. Targets named in dv/known_failures.txt still
# run; their failure is reported as a known issue and does not fail the run.

set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
parallel=${PARALLEL:-4}
mkdir -p "$build/logs"
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')

run_one() {
    local target=$1 start rc
    start=$(date +%s)
    make --no-print-directory "$target" BUILD="$build" JOBS=2 > "$build/logs/$target.log" 2>&1
    rc=$?
    echo "$rc $(( $(date +%s) - start ))" > "$build/logs/$target.rc"
}

# The top-level model builds once, alongside the unit tests, and its tests
# start when it is ready.
top_pid=""
if printf '%s\n' "$@" | grep -q '^top-'; then
    make --no-print-directory top-build BUILD="$build" JOBS=4 > "$build/logs/top-build.log" 2>&1 &
    top_pid=$!
fi

for target in $(printf '%s\n' "$@" | grep -v '^top-') ; do
    rm -f "$build/logs/$target.rc"
    run_one "$target" &
    while [ "$(jobs -r | wc -l)" -ge "$parallel" ]; do wait -n; done
done
if [ -n "$top_pid" ]; then
    wait "$top_pid" || { tail -30 "$build/logs/top-build.log"; echo "top-level build failed"; }
fi
for target in $(printf '%s\n' "$@" | grep '^top-') ; do
    rm -f "$build/logs/$target.rc"
    run_one "$target" &
    while [ "$(jobs -r | wc -l)" -ge "$parallel" ]; do wait -n; done
done
wait

pass=0
fail=0
xfail=0
failed=""
for target in "$@"; do
    read -r rc secs < "$build/logs/$target.rc"
    if [ "$rc" -eq 0 ]; then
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
    printf '%-12s %-32s %5ss\n' "$status" "$target" "$secs"
    grep -E '^(MEASURE|MISS)' "$build/logs/$target.log" | head -20 | sed 's/^/    /'
    if [ "$status" != PASS ]; then
        tail -12 "$build/logs/$target.log" | sed 's/^/    /'
    fi
done
[ -n "$failed" ] && echo "failed:$failed"
echo "known failures (listed in README, not counted): $xfail"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
