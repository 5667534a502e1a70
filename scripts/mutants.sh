#!/usr/bin/env bash
# ============================================================================
# mutants.sh : draw and run the one-line RTL mutants
# ============================================================================
# draw N KIND FILE...  draw N new lines of KIND (control or data) with shuf
#                      from FILE... and append rows
# run ci|all|ID   apply each row to a copy of the tree and run its test
#
# The table holds deliberate test bugs. A mutant is applied to a copy under
# the build folder, never to the tree itself.

set -u
cd "$(dirname "$0")/.."
table=dv/mutants/mutants.tsv
ci_units=dv/mutants/ci_units.txt
build=${BUILD:-build}

# Fixed operator list, tried in this order on a drawn line
operators=(
    ' == # != '
    ' != # == '
    ' && # || '
    ' || # && '
    ' > # >= '
    "1'b1#1'b0"
    "1'b0#1'b1"
    ' ~# '
    ' !# '
    ' + 1# + 2'
    ' - 1# - 2'
    ' & # | '
    ' | # & '
)

unit_of() {
    local base
    base=$(basename "$1" .v)
    base=${base#mdc_}
    case "$base" in
        txq*|sched*)   echo sched ;;
        timing*)       echo timing ;;
        phy_if*)       echo phy_if ;;
        ram*)          echo ram ;;
        regs*)         echo regs ;;
        hazard*|qos*)  echo hazard ;;
        port*|addr*|rd_return*) echo port ;;
        *)             echo top ;;
    esac
}

draw() {
    local count=$1 want=$2
    shift 2
    [ -f "$table" ] || printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' > "$table"
    local next
    next=$(( $(tail -n +2 "$table" | wc -l) + 1 ))
    local added=0
    while [ "$added" -lt "$count" ]; do
        local pick file line text
        pick=$(grep -n -H -v -E '^\s*(//|input|output|inout|wire|reg|localparam|parameter|module|`|$)' "$@" \
            | grep -E '(==|!=|&&|\|\||>|1.b[01]|~|!|[+-] 1| & | \| )' | shuf -n 1)
        file=${pick%%:*}
        line=$(echo "$pick" | cut -d: -f2)
        text=$(echo "$pick" | cut -d: -f3-)
        grep -q -P "^[^\t]*\t[^\t]*\t[^\t]*\t$file\t$line\t" "$table" && continue
        local op old new
        for op in "${operators[@]}"; do
            old=${op%%#*}
            new=${op#*#}
            if [[ "$text" == *"$old"* ]]; then
                local kind=data
                echo "$text" | grep -q -E '\b(if|case|state|valid|ready|grant|ok|req|ack|busy|hold|en)\b|_ok|_en\b|_valid|_ready|_state' && kind=control
                [ "$kind" = "$want" ] || continue 2
                local unit
                unit=$(unit_of "$file")
                printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$kind" "$file" "$line" \
                    "$old" "$new" "unit-$unit" >> "$table"
                next=$((next + 1))
                added=$((added + 1))
                break
            fi
        done
    done
}

run_one() {
    local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
    local dir=$build/mutants/$id
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -r rtl dv scripts Makefile "$dir"/
    if ! sed -n "${line}p" "$dir/$file" | grep -q -F -- "$old"; then
        echo "$id GONE (line no longer holds the text)"
        return 0
    fi
    local esc_old esc_new
    esc_old=$(printf '%s' "$old" | sed 's/[][\\/.*^$]/\\&/g')
    esc_new=$(printf '%s' "$new" | sed 's/[\\/&]/\\&/g')
    sed -i "${line}s/${esc_old}/${esc_new}/" "$dir/$file"
    (cd "$dir" && timeout 1200 make --no-print-directory "$test" BUILD=build SEEDS="1 2 3" JOBS=2) > "$dir/run.log" 2>&1
    if grep -q -E 'FAIL (unit|top)' "$dir/run.log"; then
        echo "$id KILLED by $test"
    elif grep -q -E '%Error|Exiting due to' "$dir/build/unit/"*/build.log "$dir/build/top/build.log" 2>/dev/null; then
        echo "$id BUILD-ERROR (not a kill)"
        return 0
    else
        echo "$id SURVIVED $test"
        return 1
    fi
}

run() {
    local which=$1 status=0
    local rows
    rows=$(tail -n +2 "$table")
    [ -z "$rows" ] && { echo "mutant table is empty"; return 1; }
    mkdir -p "$build/mutants"
    local results=$build/mutants/results.txt
    : > "$results"
    while IFS=$'\t' read -r id unit kind file line old new test; do
        if [ "$which" = ci ] && ! grep -qx "$unit" "$ci_units"; then continue; fi
        if [ "$which" != ci ] && [ "$which" != all ] && [ "$which" != "$id" ]; then continue; fi
        run_one "$id" "$file" "$line" "$old" "$new" "$test" >> "$results" &
        while [ "$(jobs -r | wc -l)" -ge 4 ]; do wait -n; done
    done <<< "$rows"
    wait
    sort "$results"
    local killed survived
    killed=$(grep -c KILLED "$results")
    local listed
    listed=$(cat dv/mutants/waived.txt dv/mutants/known_survivors.txt 2>/dev/null | awk '{print $1}')
    survived=$(grep SURVIVED "$results" | awk '{print $1}' | grep -v -x -F "${listed:-none}" | wc -l)
    grep SURVIVED "$results" | awk '{print $1}' | grep -x -F "${listed:-none}" | sed 's/^/listed survivor (waived or known issue): /'
    echo "mutants: $killed killed, $survived survived"
    [ "$survived" -eq 0 ]
}

mkdir -p "$build"
case "${1:-}" in
    draw) shift; draw "$@" ;;
    run)  run "${2:-ci}" ;;
    *)    echo "usage: $0 draw N control|data FILE... | run ci|all|ID"; exit 2 ;;
esac
