#!/bin/bash
# ============================================================================
# run.sh : check the ordering models with rumur
# ============================================================================
# Usage: dv/model/run.sh [build directory]
set -u

MODEL_DIR=$(cd "$(dirname "$0")" && pwd)
BUILD_DIR=${1:-build/model}
LIMIT=300
CFLAGS="-O2 -mcx16"
status=0

mkdir -p "$BUILD_DIR"

# ----------------------------------------------------------------------------
# Models and their deadlock mode
# ----------------------------------------------------------------------------
# msg.m ends in a state with only a stuttering rule, so a stuck state is a
# deadlock. sched.m is an endless clocked loop whose progress is checked by
# its starvation bound, so deadlock detection is off there.
run_model() {
    local name=$1
    local deadlock=$2
    local log="$BUILD_DIR/$name.log"
    local start
    local elapsed
    local rc

    if ! rumur --deadlock-detection "$deadlock" "$MODEL_DIR/$name.m" \
            --output "$BUILD_DIR/$name.c" > "$log" 2>&1; then
        echo "FAIL $name: rumur"
        return 1
    fi
    if ! gcc $CFLAGS -o "$BUILD_DIR/$name" "$BUILD_DIR/$name.c" -lpthread >> "$log" 2>&1; then
        echo "FAIL $name: gcc"
        return 1
    fi

    start=$(date +%s)
    timeout "$LIMIT" "$BUILD_DIR/$name" >> "$log" 2>&1
    rc=$?
    elapsed=$(( $(date +%s) - start ))

    if [ "$rc" -eq 124 ]; then
        echo "FAIL $name: over $LIMIT s"
        return 1
    fi
    if [ "$rc" -ne 0 ] || ! grep -q "No error found" "$log"; then
        echo "FAIL $name: see $log"
        return 1
    fi
    echo "PASS $name: $(grep -E '^[[:space:]]*[0-9]+ states' "$log" | tr -s ' \t' ' ') ($elapsed s)"
    return 0
}

run_model msg stuck || status=1
run_model sched off || status=1
exit $status
