#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run make targets on every core and summarize
# ============================================================================
# Usage: scripts/run_tests.sh TARGET...
#
# CORES (default nproc) cores are shared out. A model build holds as many
# cores as it runs compile jobs, any other target one. The top-level model
# builds first, alongside the other targets, and each seed of a top-level
# test runs as its own job once the model is ready. Mutants whose test is a
# top-level test build their own model without coverage, so they gain nothing
# from the top-level build and start beside it, two compile jobs each, as
# the longest jobs of the run. Targets named in
# dv/known_failures.txt still run; their failure is reported as a known
# issue and does not fail the run.

set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
cores=${CORES:-$(nproc)}
top_jobs=${TOP_JOBS:-$(( cores > 4 ? cores / 2 : cores ))}
mutant_jobs=$(( cores > 4 ? 2 : 1 ))
mkdir -p "$build/logs"
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')

# Job: LABEL JOBS MAKE-ARGUMENT...
run_one() {
    local label=$1 jobs=$2 start rc cpu TIMEFORMAT='%0U %0S'
    shift 2
    start=$(date +%s)
    cpu=$( { time make --no-print-directory "$@" BUILD="$build" JOBS="$jobs" \
        > "$build/logs/$label.log" 2>&1 ; echo $? > "$build/logs/$label.status" ; } 2>&1 )
    rc=$(cat "$build/logs/$label.status")
    echo "$rc $(( $(date +%s) - start )) $(( ${cpu% *} + ${cpu#* } ))" > "$build/logs/$label.rc"
}

seeds_of() {
    local seeds
    seeds=$(awk -v t="$1" '$1 == t {for (i = 2; i <= NF; i++) print $i}' dv/tb/tests.txt)
    echo "${seeds:-1}"
}

mutant_test() {
    awk -F'\t' -v id="$1" '$1 == id {print $8}' dv/mutants/mutants.tsv
}

# ----------------------------------------------------------------------------
# Queue: LABEL WEIGHT MAKE-ARGUMENT...
# ----------------------------------------------------------------------------
queue=()
top_tests=()
top_mutants=()
for target in "$@"; do
    case "$target" in
        top-build) ;;
        top-*)
            top_tests+=("$target") ;;
        mutant-*)
            if [[ "$(mutant_test "${target#mutant-}")" == top-* ]]; then
                top_mutants+=("$target $mutant_jobs $target")
            else
                queue+=("$target 1 $target")
            fi ;;
        *)
            queue+=("$target 1 $target") ;;
    esac
done
for target in "$@" ${top_tests[@]+"${top_tests[@]}"}; do rm -f "$build/logs/$target"*.rc; done
rm -f "$build/logs/top-build.rc"

top_state=none
if [ ${#top_tests[@]} -gt 0 ] || [ ${#top_mutants[@]} -gt 0 ] || printf '%s\n' "$@" | grep -q -x top-build; then
    queue=("top-build $top_jobs top-build" ${top_mutants[@]+"${top_mutants[@]}"} "${queue[@]}")
    top_state=building
fi

declare -A weight_of
declare -A label_of
used=0

reap() {
    local pid
    wait -n -p pid
    used=$(( used - weight_of[$pid] ))
    if [ "${label_of[$pid]}" = top-build ]; then
        top_ready
    fi
    unset "weight_of[$pid]" "label_of[$pid]"
}

# Top-level tests go ahead of the remaining queue, one job per seed
top_ready() {
    local rc target seed runs=()
    read -r rc _ < "$build/logs/top-build.rc"
    for target in ${top_tests[@]+"${top_tests[@]}"}; do
        for seed in $(seeds_of "${target#top-}"); do
            if [ "$rc" -eq 0 ]; then
                runs+=("$target@$seed 1 -o $build/top/sim $target SEED=$seed")
            else
                echo "top-level build failed" > "$build/logs/$target@$seed.log"
                echo "1 0" > "$build/logs/$target@$seed.rc"
            fi
        done
    done
    queue=(${runs[@]+"${runs[@]}"} ${queue[@]+"${queue[@]}"})
    top_state=done
}

while [ ${#queue[@]} -gt 0 ] || [ ${#weight_of[@]} -gt 0 ]; do
    started=0
    for index in "${!queue[@]}"; do
        read -r label weight arguments <<< "${queue[$index]}"
        if [ $(( used + weight )) -le "$cores" ] || [ "$used" -eq 0 ]; then
            # shellcheck disable=SC2086
            run_one "$label" "$weight" $arguments &
            weight_of[$!]=$weight
            label_of[$!]=$label
            used=$(( used + weight ))
            unset "queue[$index]"
            queue=(${queue[@]+"${queue[@]}"})
            started=1
            break
        fi
    done
    [ "$started" -eq 0 ] && reap
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
pass=0
fail=0
xfail=0
failed=""
mutants_ok=0
mutants_failed=0
total_cpu=0
if [ "$top_state" = done ]; then
    read -r rc secs cpu < "$build/logs/top-build.rc"
    echo "top-level build ${secs}s, ${cpu}s of CPU"
fi
for target in "$@"; do
    [ "$target" = top-build ] && continue
    rc=0
    secs=0
    labels=$target
    [[ "$target" == top-* ]] && labels=$(for seed in $(seeds_of "${target#top-}"); do echo "$target@$seed"; done)
    for label in $labels; do
        if [ -f "$build/logs/$label.rc" ]; then
            read -r label_rc label_secs label_cpu < "$build/logs/$label.rc"
            total_cpu=$(( total_cpu + ${label_cpu:-0} ))
        else
            label_rc=1
            label_secs=0
        fi
        [ "$label_rc" -ne 0 ] && rc=$label_rc
        secs=$(( secs + label_secs ))
    done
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
    if [[ "$target" == mutant-* ]]; then
        [ "$status" = PASS ] && mutants_ok=$((mutants_ok + 1)) || mutants_failed=$((mutants_failed + 1))
        [ "$status" = PASS ] && continue
    fi
    printf '%-12s %-32s %5ss\n' "$status" "$target" "$secs"
    for label in $labels; do
        grep -E '^(MEASURE|MISS)' "$build/logs/$label.log" 2>/dev/null | head -20 | sed 's/^/    /'
        if [ "$status" != PASS ]; then
            tail -12 "$build/logs/$label.log" 2>/dev/null | sed 's/^/    /'
        fi
    done
done
if [ $((mutants_ok + mutants_failed)) -gt 0 ]; then
    echo "mutants: $mutants_ok killed or listed, $mutants_failed survived or not run"
fi
[ -n "$failed" ] && echo "failed:$failed"
echo "CPU time of all jobs: $(( total_cpu + ${cpu:-0} ))s"
echo "known failures (listed in README, not counted): $xfail"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
