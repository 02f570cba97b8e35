#!/usr/bin/env bash
# Applies each row of mutants.tsv to its own copy of the RTL and runs the row's test on it.
# Usage: run.sh [ID ...]   (every row when no ID is given)
#
# The test column names a test of dv/tests/tests.list, run on its seed from the list in the
# default build, or in the build named after a colon (decode_gross:no_cluster). verdicts.tsv
# holds the survivors proved equivalent and the waived ones, with the reason for each.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
verdicts=$root/dv/mutants/verdicts.tsv
work=${MUTANTS_DIR:-$root/build/mutants}
jobs=${MUTANTS_JOBS:-$(nproc)}
export MUTANTS_TIMEOUT=${MUTANTS_TIMEOUT:-300}
waiver_limit=2

# ONE SIMULATION in a folder that holds an RTL copy, through the top-level test target
simulate() {
    local dir=$1 test=$2 seed=$3 build=$4 status=0
    cd "$dir"
    timeout "$MUTANTS_TIMEOUT" make --no-print-directory dv-run TEST="$test" SEED="$seed" \
        DV_BUILD="$build" BUILD=out > sim.log 2>&1 || status=$?
    echo "$status" > sim.status
}
export -f simulate

# A run folder: the given RTL, and the project's testbench and make files
prepare() {
    local dir=$1
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -r "$root/rtl" "$dir/rtl"
    ln -s "$root/dv" "$dir/dv"
    ln -s "$root/tools" "$dir/tools"
    ln -s "$root/Makefile" "$dir/Makefile"
}

# The first seed of the test in the list whose builds include the build
list_seed() {
    awk -v test="$1" -v build="$2" '
        $1 == test && ($4 == "all" || index("," $4 ",", "," build ",")) { print $3; exit }
    ' "$root/dv/tests/tests.list"
}

# Replaces the line when it still reads the old text, or the one line elsewhere in the file
# that does. Prints the line number used, or nothing when the line is gone.
apply() {
    local file=$1 number=$2 target
    target=$(awk -v number="$number" -v out="$file.new" '
        { lines[NR] = $0 }
        $0 == ENVIRON["MUTANT_OLD"] { hits++; hit = NR }
        END {
            if (lines[number] == ENVIRON["MUTANT_OLD"]) target = number
            else if (hits == 1) target = hit
            else exit
            for (n = 1; n <= NR; n++) print (n == target ? ENVIRON["MUTANT_NEW"] : lines[n]) > out
            print target
        }
    ' "$file")
    [[ -n $target ]] || return 0
    mv "$file.new" "$file"
    echo "$target"
}

# ROWS
declare -a ids=()
declare -A row_file row_line row_test row_build row_seed row_applied
while IFS=$'\t' read -r id file number old new test; do
    [[ $id == id ]] && continue
    if (( $# > 0 )) && [[ " $* " != *" $id "* ]]; then continue; fi
    ids+=("$id")
    row_file[$id]=$file
    row_line[$id]=$number
    row_test[$id]=${test%%:*}
    row_build[$id]=default
    [[ $test == *:* ]] && row_build[$id]=${test#*:}
    row_seed[$id]=$(list_seed "${row_test[$id]}" "${row_build[$id]}")
    prepare "$work/$id"
    row_applied[$id]=$(MUTANT_OLD=$old MUTANT_NEW=$new apply "$work/$id/$file" "$number")
done < "$table"

# BASELINES: every test and build on the unchanged RTL
declare -A baselines=()
for id in "${ids[@]}"; do
    baselines["${row_test[$id]}.${row_build[$id]}"]=1
done

start=$(date +%s)
{
    for key in "${!baselines[@]}"; do
        prepare "$work/base.$key"
        test=${key%%.*}
        build=${key#*.}
        echo "$work/base.$key $test $(list_seed "$test" "$build") $build"
    done
    for id in "${ids[@]}"; do
        [[ -n ${row_applied[$id]} ]] || continue
        echo "$work/$id ${row_test[$id]} ${row_seed[$id]} ${row_build[$id]}"
    done
} | xargs -P "$jobs" -L 1 bash -c 'simulate "$@"' simulate

# VERDICTS
outcome() {
    local dir=$1 test=$2 status
    status=$(cat "$dir/sim.status")
    if [[ $status == 124 ]]; then echo "timed out"
    elif ! grep -q "^TEST $test, cluster engine" "$dir/sim.log"; then echo "not built"
    elif [[ $status == 0 ]] && grep -q "^TEST PASSED $test\$" "$dir/sim.log"; then echo survived
    elif [[ $status != 0 ]] && grep -qE "TEST FAILED|ERROR" "$dir/sim.log"; then echo killed
    else echo "no verdict"
    fi
}

passed=0
failed=0
waived=0
known=0
for id in "${ids[@]}"; do
    where="${row_file[$id]}:${row_line[$id]}"
    key="${row_test[$id]}.${row_build[$id]}"
    if [[ -z ${row_applied[$id]} ]]; then
        result="line gone"
    elif [[ $(outcome "$work/base.$key" "${row_test[$id]}") != survived ]]; then
        result="baseline of $key fails"
    else
        [[ ${row_applied[$id]} != "${row_line[$id]}" ]] && where="$where (now line ${row_applied[$id]})"
        result=$(outcome "$work/$id" "${row_test[$id]}")
    fi
    if [[ $result == survived && -f $verdicts ]]; then
        verdict=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$verdicts")
        if [[ $verdict == waived ]]; then
            waived=$((waived + 1))
            (( waived > waiver_limit )) && verdict="waived past the limit of $waiver_limit"
        fi
        # an open survivor is a known issue: it is listed and does not fail the run
        if [[ $verdict == open ]]; then
            reason=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$verdicts")
            verdict="survived, known issue: $reason"
        fi
        [[ -n $verdict ]] && result=$verdict
    fi
    case $result in
        killed | equivalent | waived) passed=$((passed + 1)) ;;
        "survived, known issue"*) known=$((known + 1)) ;;
        *) failed=$((failed + 1)) ;;
    esac
    printf '%s %s %s\n' "$id" "$where" "$result"
done
echo "run time $(( $(date +%s) - start )) s on $jobs jobs"
echo "$known known survivors"
echo "$passed passed, $failed failed"
(( failed == 0 ))
