#!/usr/bin/env bash
# ============================================================================
# mutants.sh : draw and run the one-line RTL mutants
# ============================================================================
# draw N KIND FILE...  draw N new lines of KIND (control or data) with shuf
#                      from FILE... and append rows
# run ci|all|ID        apply each row to a copy of the tree and run its test
# summary ci|all|ID    count the last results and fail on any open row
# list ci|all          list the row ids
# repoint [REF] [ID...] move rows whose statement moved since REF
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
        txq*|sched*)            echo sched ;;
        timing*)                echo timing ;;
        phy_if*|sync_fifo*)     echo phy_if ;;
        ram*)                   echo ram ;;
        regs*)                  echo regs ;;
        hazard*|qos*)           echo hazard ;;
        port*|addr*|rd_return*) echo port ;;
        refresh*)               echo refresh ;;
        fsp_seq*)               echo fsp_seq ;;
        power*)                 echo power ;;
        calib*)                 echo calib ;;
        chan*)                  echo chan ;;
        *)                      echo top ;;
    esac
}

# Units without a testbench of their own are caught at the top level
test_of() {
    case "$1" in
        chan|top) echo top-axi_random ;;
        *)        echo "unit-$1" ;;
    esac
}

# Every row is run and counted by its id, so an id may appear only once
unique_ids() {
    [ -f "$table" ] || return 0
    local dups
    dups=$(tail -n +2 "$table" | cut -f1 | sort | uniq -d | tr '\n' ' ')
    if [ -n "$dups" ]; then
        echo "$table holds duplicate ids: ${dups% }; give each row its own id before a draw, run or summary"
        return 1
    fi
}

# Rows leave the table, so new ids start above the largest one in it
largest_id() {
    tail -n +2 "$table" | cut -f1 | sed -n 's/^M0*\([0-9][0-9]*\)$/\1/p' | sort -n | tail -1
}

draw() {
    local count=$1 want=$2
    shift 2
    [ -f "$table" ] || printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' > "$table"
    unique_ids || return 1
    local next
    next=$(( $(largest_id) + 1 ))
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
                    "$old" "$new" "$(test_of "$unit")" >> "$table"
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
        echo "$id GONE $file:$line no longer holds the text" | tee "$dir/result"
        return 1
    fi
    local esc_old esc_new
    esc_old=$(printf '%s' "$old" | sed 's/[][\\/.*^$]/\\&/g')
    esc_new=$(printf '%s' "$new" | sed 's/[\\/&]/\\&/g')
    sed -i "${line}s/${esc_old}/${esc_new}/" "$dir/$file"
    (cd "$dir" && timeout 1500 make --no-print-directory "$test" BUILD=build SEEDS="1 2 3" \
        JOBS="${MUTANT_JOBS:-2}" COVERAGE=0) > "$dir/run.log" 2>&1
    local rc=$?

    # A wall-clock time-out or a build error is never a kill
    local status
    if [ "$rc" -eq 124 ] || grep -q -E 'FAIL (unit|top) .*\(rc 124\)' "$dir/run.log"; then
        status="TIMEOUT $test"
    elif grep -q -E 'FAIL (unit|top)' "$dir/run.log"; then
        status="KILLED by $test"
    elif [ "$rc" -ne 0 ]; then
        status="BUILD-ERROR $test"
    else
        status="SURVIVED $test"
    fi
    echo "$id $status" | tee "$dir/result"
    case "$status" in
        KILLED*)   return 0 ;;
        SURVIVED*) listed "$id" ;;
        *)         return 1 ;;
    esac
}

# Waived, proved-equivalent and known survivors do not fail a run
listed_in() {
    awk '{print $1}' "dv/mutants/$1.txt" 2>/dev/null | grep -q -x -F "$2"
}

listed() {
    listed_in waived "$1" || listed_in equivalent "$1" || listed_in known_survivors "$1"
}

# Row ids of ci, all or one id
select_rows() {
    local which=$1
    tail -n +2 "$table" | while IFS=$'\t' read -r id unit _; do
        case "$which" in
            ci)  grep -q -x "$unit" "$ci_units" && echo "$id" ;;
            all) echo "$id" ;;
            *)   [ "$which" = "$id" ] && echo "$id" ;;
        esac
    done
}

run() {
    local which=$1 parallel=${PARALLEL:-$(( $(nproc) / 2 ))}
    unique_ids || return 1
    local ids
    ids=$(select_rows "$which")
    [ -z "$ids" ] && { echo "no mutant rows for $which"; return 1; }
    mkdir -p "$build/mutants"
    local id
    for id in $ids; do
        IFS=$'\t' read -r _ _ _ file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
        run_one "$id" "$file" "$line" "$old" "$new" "$test" > /dev/null &
        while [ "$(jobs -r | wc -l)" -ge "$parallel" ]; do wait -n; done
    done
    wait
    summary "$which"
}

# Counts of the selected rows from their last results. A row fails when it
# has no result, is gone, does not build, times out, survives without a
# listing or is killed only by a test in dv/known_failures.txt. In a count of
# more than one row, an equivalent row also needs its proof to have passed in
# the same build folder.
summary() {
    local which=$1 id result test proof failing
    local rows=0 killed=0 equivalent=0 waived=0 known=0 failed=0
    unique_ids || return 1
    failing=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
    for id in $(select_rows "$which"); do
        rows=$((rows + 1))
        result=$(cat "$build/mutants/$id/result" 2>/dev/null) || result="$id NO-RESULT"
        case "$result" in
            "$id KILLED by "*)
                test=${result##* }
                if echo "$failing" | grep -q -x -F "$test"; then
                    echo "$result, which is a listed known failure"
                    failed=$((failed + 1))
                else
                    [ "$which" = "$id" ] && echo "$result"
                    killed=$((killed + 1))
                fi ;;
            "$id SURVIVED "*)
                proof=$(awk -v id="$id" '$1 == id' dv/mutants/equivalent.txt | grep -o -E 'make formal-[A-Za-z0-9_]+' | head -1)
                proof=${proof#make formal-}
                if listed_in waived "$id"; then
                    echo "$result, waived"
                    waived=$((waived + 1))
                elif listed_in equivalent "$id" && [ "$which" = "$id" ]; then
                    echo "$result, listed as equivalent (formal-$proof)"
                    equivalent=$((equivalent + 1))
                elif listed_in equivalent "$id" && tail -1 "$build/formal/$proof.log" 2>/dev/null | grep -q 'DONE (PASS'; then
                    echo "$result, proved equivalent by formal-$proof"
                    equivalent=$((equivalent + 1))
                elif listed_in equivalent "$id"; then
                    echo "$result, listed as equivalent but formal-$proof has not passed in $build"
                    failed=$((failed + 1))
                elif listed_in known_survivors "$id"; then
                    echo "$result, known survivor"
                    known=$((known + 1))
                else
                    echo "$result"
                    failed=$((failed + 1))
                fi ;;
            *)
                echo "$result"
                failed=$((failed + 1)) ;;
        esac
    done

    # The customer allows two waivers in the whole table
    local waivers
    waivers=$(grep -c -E '^M[0-9]+ ' dv/mutants/waived.txt)
    if [ "$which" = all ] && [ "$waivers" -gt 2 ]; then
        echo "waived.txt lists $waivers rows, more than two"
        failed=$((failed + 1))
    fi
    if [ "$which" = all ] || [ "$which" = ci ]; then
        echo "mutants: $rows rows, $killed killed, $equivalent proved equivalent, $waived waived, $known known survivors, $failed failed"
    fi
    [ "$failed" -eq 0 ]
}

trim() {
    sed 's/^[[:space:]]*//; s/[[:space:]]*$//'
}

# Move each row to the line that now holds its statement. REF is the git
# revision or the tree that the table's line numbers refer to, by default the
# last commit that changed the table. A row moves to the line that holds the
# same statement, preferring one with the same neighbours and then the one
# nearest the old line. A row whose statement or file is gone is reported and
# left in place, and the command then fails: by the rule of the table such a
# row is removed by hand.
repoint() {
    local ref
    if [ $# -gt 0 ] && ! [[ "$1" =~ ^M[0-9]+$ ]]; then
        ref=$1
        shift
    else
        # The table's lines refer to its last commit only while it is unchanged
        if ! git diff --quiet HEAD -- "$table"; then
            echo "$table has uncommitted changes; commit them or name REF"
            return 1
        fi
        ref=$(git log -1 --format=%H -- "$table")
    fi
    local tmp gone=0
    tmp=$(mktemp)
    head -1 "$table" > "$tmp"
    local id unit kind file line old new test text found
    while IFS=$'\t' read -r id unit kind file line old new test; do
        if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -q -x "$id"; then
            :
        elif [ ! -f "$file" ]; then
            echo "$id GONE $file no longer exists"
            gone=$((gone + 1))
        else
            if [ -d "$ref" ]; then
                cat "$ref/$file" > "$tmp.ref" 2>/dev/null
            else
                git show "$ref:$file" > "$tmp.ref" 2>/dev/null
            fi
            text=$(sed -n "${line}p" "$tmp.ref")
            if [ -z "$(echo "$text" | trim)" ]; then
                echo "$id no reference text at $ref $file:$line"
            elif [[ "$text" != *"$old"* ]]; then
                # The row was already stale at REF, so its statement is unknown
                echo "$id GONE $file:$line does not hold '$old' at $ref either"
                gone=$((gone + 1))
            elif [ "$(sed -n "${line}p" "$file" | trim)" != "$(echo "$text" | trim)" ]; then
                found=$(awk -v l="$line" '
                    function trim(s) { gsub(/^[ \t]+|[ \t]+$/, "", s); return s }
                    FNR == 1 { part++ }
                    part == 1 { ref[FNR] = trim($0); next }
                    { cur[FNR] = trim($0); n = FNR }
                    END {
                        for (i = 1; i <= n; i++) {
                            if (cur[i] != ref[l]) continue
                            score = (cur[i - 1] == ref[l - 1]) + (cur[i + 1] == ref[l + 1])
                            d = i - l; if (d < 0) d = -d
                            print 2 - score, d, i
                        }
                    }' "$tmp.ref" "$file" | sort -n -k1,1 -k2,2)
                if [ -n "$found" ]; then
                    local count
                    count=$(echo "$found" | wc -l)
                    found=$(echo "$found" | head -1 | cut -d' ' -f3)
                    echo "$id moved $file:$line -> $found ($count candidates)"
                    line=$found
                else
                    # The nearest line that still holds the old text is only a hint
                    local near
                    near=$(grep -n -F -- "$old" "$file" | cut -d: -f1 |
                        awk -v l="$line" '{d = $1 - l; if (d < 0) d = -d; print d, $1}' |
                        sort -n | head -1 | cut -d' ' -f2)
                    echo "$id GONE $file:$line '$(echo "$text" | trim)'${near:+ (nearest line with '$old': $near)}"
                    gone=$((gone + 1))
                fi
            fi
        fi
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$file" "$line" "$old" "$new" "$test" >> "$tmp"
    done < <(tail -n +2 "$table")
    cat "$tmp" > "$table"
    rm -f "$tmp" "$tmp.ref"
    if [ "$gone" -gt 0 ]; then
        echo "$gone rows lost their statement; remove them from the table"
        return 1
    fi
}

mkdir -p "$build"
case "${1:-}" in
    draw) shift; draw "$@" ;;
    run)     run "${2:-ci}" ;;
    summary) summary "${2:-ci}" ;;
    list)    select_rows "${2:-ci}" ;;
    repoint) shift; repoint "$@" ;;
    *)       echo "usage: $0 draw N control|data FILE... | run|summary|list ci|all|ID | repoint [REF] [ID...]"; exit 2 ;;
esac
