#!/usr/bin/env bash
# Applies each row of mutants.tsv to its own copy of the RTL and runs the row's test on it.
# Every row is a deliberate test bug. It is applied to a copy under the run folder, and never to
# rtl/ or to a build option of the design.
# Usage: run.sh [ID ...]   (every row when no ID is given)
#        run.sh --prove ID [CONFIG]   (only the equivalence proof of one row, from its verdict's
#                                      configuration or the one given, such as eqy/M35.eqy)
#
# The test column names a test of dv/tests/tests.list, run in the default build, or in the
# build named after a colon (decode_gross:no_cluster), on the test's first seed listed for that
# build, or on the seed named after a dot (decode_gross.alt). A post-processor build (osd,
# osd_small) names a test of dv/osd/tests.list instead. A killed row names the run of the list
# that kills it for the least CPU time found by cheapest.py (cheapest.tsv), and a survivor a
# short run that reaches its line. verdicts.tsv gives every survivor its verdict and reason.
# An "equivalent" row has its proof run here by eqy, from the configuration in its proof column
# (eqy/ID.eqy), and passes only when eqy proves every partition. At most two of the decoder's
# rows and two of the post-processor's may be "waived". An "open" row has neither a test, a proof
# nor a waiver; it is reported with its reason as a known issue and listed in the README, and
# does not fail the run. A survivor with any other verdict, or none, fails the run.
# A "control" row is a killed row whose proof is run too and must find a partition that is not
# equivalent, which shows in every run that the proofs can see a real difference.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
verdicts=$root/dv/mutants/verdicts.tsv
work=${MUTANTS_DIR:-$root/build/mutants}
jobs=${MUTANTS_JOBS:-$(nproc)}
export MUTANTS_TIMEOUT=${MUTANTS_TIMEOUT:-300}
export MUTANTS_PROOF_TIMEOUT=${MUTANTS_PROOF_TIMEOUT:-3600}
export MUTANTS_PROOF_CPU=${MUTANTS_PROOF_CPU:-900}
# partitions proved side by side in one proof: all cores for a proof run alone, and in a run of
# the table enough for the proofs that run side by side to fill the cores
proof_jobs_set=${MUTANTS_PROOF_JOBS:-}
export MUTANTS_ROOT=$root
# at most two waivers in each block's rows, the decoder's (to M48) and the post-processor's
waiver_limit=2

# ONE SIMULATION in a folder that holds an RTL copy, through the top-level test target
simulate() {
    local dir=$1 test=$2 seed=$3 build=$4 status=0
    cd "$dir"
    case $build in
        osd | osd_small)
            /usr/bin/time -f '%U %S %e' -o sim.time timeout "$MUTANTS_TIMEOUT" make --no-print-directory osd-run TEST="$test" SEED="$seed" \
                OSD_BUILD="$build" BUILD=out > sim.log 2>&1 || status=$? ;;
        *)
            /usr/bin/time -f '%U %S %e' -o sim.time timeout "$MUTANTS_TIMEOUT" make --no-print-directory dv-run TEST="$test" SEED="$seed" \
                DV_BUILD="$build" BUILD=out > sim.log 2>&1 || status=$? ;;
    esac
    echo "$status" > sim.status
}
export -f simulate

# ONE EQUIVALENCE PROOF under eqy, in the row's folder, where the configuration reads the
# original RTL from gold/ and the row's copy from gate/. A configuration with a strategy
# timeout line is refused. Each process of the proof may use at most MUTANTS_PROOF_CPU seconds
# of CPU time, and MUTANTS_PROOF_TIMEOUT is a wall-clock limit for a proof that hangs. Both
# can only fail a proof.
prove() {
    local dir=$1 config=$2 status=0 name
    local file=$MUTANTS_ROOT/dv/mutants/$config
    rm -rf "$dir/proof" "$dir/proof.time"
    mkdir -p "$dir/proof"
    ln -s "$MUTANTS_ROOT" "$dir/proof/gold"
    ln -s .. "$dir/proof/gate"
    if [[ ! -f $file ]]; then
        echo "no proof configuration dv/mutants/$config" > "$dir/proof.log"
        status=2
    elif grep -qE '^[[:space:]]*use[[:space:]]+sat' "$file"; then
        # eqy's sat strategy finds no model in its base case once the gate copy holds registers,
        # so it passes partitions that differ
        echo "refused: dv/mutants/$config uses the sat strategy" > "$dir/proof.log"
        status=2
    elif grep -qE '^[[:space:]]*timeout[[:space:]]' "$file"; then
        echo "refused: dv/mutants/$config gives a strategy a wall-clock timeout" > "$dir/proof.log"
        status=2
    else
        # abc can hang under a long temporary path
        (cd "$dir/proof" && ulimit -t "$MUTANTS_PROOF_CPU" && TMPDIR=/tmp /usr/bin/time -f '%U %S %e' -o ../proof.time \
            timeout "$MUTANTS_PROOF_TIMEOUT" eqy -f -j "$MUTANTS_PROOF_JOBS" -d work \
            "$file") > "$dir/proof.log" 2>&1 || status=$?
        # A pin, apply or noapply line whose partition is not there would leave that partition
        # to strategies it was kept from, so the proof fails.
        if [[ $status == 0 ]]; then
            for name in $(awk '$1 ~ /^(pin|apply|noapply)$/ && $2 != "*" { print $2 }' "$file"); do
                if [[ ! -d $dir/proof/work/strategies/$name ]]; then
                    echo "no partition $name, which dv/mutants/$config routes" >> "$dir/proof.log"
                    status=3
                fi
            done
        fi
    fi
    echo "$status" > "$dir/proof.status"
}
export -f prove

job() {
    local kind=$1
    shift
    "$kind" "$@"
}
export -f job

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

# The seed of the test in the list whose builds include the build, the first one or the one of
# the seed name given fourth, or its seed name when the third argument is "name". "all" names
# the three shipped builds only, or both post-processor builds in its own list.
list_seed() {
    local list=$root/dv/tests/tests.list all=",default,no_cluster,no_soft," column=3
    if [[ $2 == osd || $2 == osd_small ]]; then
        list=$root/dv/osd/tests.list
        all=",osd,osd_small,"
    fi
    [[ ${3:-} == name ]] && column=2
    awk -v test="$1" -v build="$2" -v all="$all" -v column="$column" -v seedname="${4:-}" '
        $1 == test && (seedname == "" || $2 == seedname) &&
        (($4 == "all" && index(all, "," build ",")) ||
                       index("," $4 ",", "," build ",")) { print $column; exit }
    ' "$list"
}

# A test run of the same call that passed on the unchanged RTL stands for the baseline. Its
# folder is given in MUTANTS_BASELINES (MUTANTS_OSD_BASELINES for the post-processor), and its
# status file is BUILD/TEST.SEEDNAME.status.
baseline_folder() {
    if [[ $1 == osd || $1 == osd_small ]]; then echo "${MUTANTS_OSD_BASELINES:-}"
    else echo "${MUTANTS_BASELINES:-}"
    fi
}

baseline_done() {
    local test=$1 build=$2 seedname=$3 folder
    folder=$(baseline_folder "$build")
    [[ -n $folder ]] || return 1
    [[ $(cat "$folder/$build/$test.$seedname.status" 2>/dev/null) == pass ]]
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

verdict_field() {
    awk -F'\t' -v id="$1" -v column="$2" '$1 == id { print $column }' "$verdicts"
}

prove_only=
prove_config=
if [[ ${1:-} == --prove ]]; then
    prove_only=${2:?row id}
    prove_config=${3:-}
    set -- "$prove_only"
fi

# ROWS
[[ -f $verdicts ]] || { echo "missing $verdicts"; exit 1; }
declare -a ids=()
declare -A row_file row_line row_test row_build row_seed row_seedname row_applied
while IFS=$'\t' read -r id file number old new test; do
    [[ $id == id ]] && continue
    if (( $# > 0 )) && [[ " $* " != *" $id "* ]]; then continue; fi
    ids+=("$id")
    row_file[$id]=$file
    row_line[$id]=$number
    row_test[$id]=${test%%:*}
    row_build[$id]=default
    [[ $test == *:* ]] && row_build[$id]=${test#*:}
    row_seedname[$id]=
    if [[ ${row_test[$id]} == *.* ]]; then
        row_seedname[$id]=${row_test[$id]#*.}
        row_test[$id]=${row_test[$id]%%.*}
    fi
    row_seed[$id]=$(list_seed "${row_test[$id]}" "${row_build[$id]}" seed "${row_seedname[$id]}")
    row_seedname[$id]=$(list_seed "${row_test[$id]}" "${row_build[$id]}" name "${row_seedname[$id]}")
    prepare "$work/$id"
    row_applied[$id]=$(MUTANT_OLD=$old MUTANT_NEW=$new apply "$work/$id/$file" "$number")
done < "$table"

if [[ -n $prove_only ]]; then
    export MUTANTS_PROOF_JOBS=${proof_jobs_set:-$(nproc)}
    [[ -n ${row_applied[$prove_only]:-} ]] || { echo "$prove_only: no such row, or its line is gone"; exit 1; }
    prove "$work/$prove_only" "${prove_config:-$(verdict_field "$prove_only" 3)}"
    cat "$work/$prove_only/proof.log"
    exit "$(cat "$work/$prove_only/proof.status")"
fi

# BASELINES: every test and build on the unchanged RTL
declare -A baselines=()
for id in "${ids[@]}"; do
    [[ -n ${row_seed[$id]} ]] && baselines["${row_test[$id]}.${row_seedname[$id]}.${row_build[$id]}"]=1
done

export MUTANTS_PROOF_JOBS=${proof_jobs_set:-$(( ($(nproc) + jobs - 1) / jobs ))}
start=$(date +%s)
{
    # proofs first, as they take longest
    for id in "${ids[@]}"; do
        [[ -n ${row_applied[$id]} && $(verdict_field "$id" 2) =~ ^(equivalent|control)$ ]] || continue
        echo "prove $work/$id $(verdict_field "$id" 3)"
    done
    for key in "${!baselines[@]}"; do
        test=${key%%.*}
        seedname=${key#*.}
        seedname=${seedname%.*}
        build=${key##*.}
        if baseline_done "$test" "$build" "$seedname"; then
            rm -rf "$work/base.$key"
            mkdir -p "$work/base.$key"
            cp "$(baseline_folder "$build")/$build/$test.$seedname.log" "$work/base.$key/sim.log"
            echo 0 > "$work/base.$key/sim.status"
            continue
        fi
        prepare "$work/base.$key"
        echo "simulate $work/base.$key $test $(list_seed "$test" "$build" seed "$seedname") $build"
    done
    for id in "${ids[@]}"; do
        [[ -n ${row_applied[$id]} && -n ${row_seed[$id]} ]] || continue
        echo "simulate $work/$id ${row_test[$id]} ${row_seed[$id]} ${row_build[$id]}"
    done
} | xargs -r -P "$jobs" -L 1 bash -c 'job "$@"' job

# VERDICTS
outcome() {
    local dir=$1 test=$2 status
    status=$(cat "$dir/sim.status")
    if [[ $status == 124 ]]; then echo "timed out"
    elif ! grep -qE "^TEST $test, (cluster engine|MAX_ROWS)" "$dir/sim.log"; then echo "not built"
    elif [[ $status == 0 ]] && grep -q "^TEST PASSED $test\$" "$dir/sim.log"; then echo survived
    elif [[ $status != 0 ]] && grep -qE "TEST FAILED|ERROR" "$dir/sim.log"; then echo killed
    else echo "no verdict"
    fi
}

# The proof's outcome in a few words
proof_result() {
    local dir=$1 status
    status=$(cat "$dir/proof.status" 2>/dev/null || echo none)
    if [[ $status == none ]]; then echo "no proof run"
    elif grep -q '^refused: ' "$dir/proof.log"; then head -n 1 "$dir/proof.log"
    elif grep -q '^no proof configuration' "$dir/proof.log"; then head -n 1 "$dir/proof.log"
    elif [[ $status == 124 ]]; then echo "proof timed out after $MUTANTS_PROOF_TIMEOUT s"
    elif grep -q '^no partition ' "$dir/proof.log"; then grep -m 1 '^no partition ' "$dir/proof.log"
    elif [[ $status == 0 ]] && grep -q "DONE (PASS, rc=0)" "$dir/proof.log"; then
        echo "every partition proved equivalent by eqy"
    elif grep -q "partitions not equivalent" "$dir/proof.log"; then
        echo "not equivalent: $(grep -m 1 -o "partition '[^']*'" "$dir/proof.log")"
    else
        echo "no answer from eqy: $(grep -m 1 -E "Could not|ERROR|rror" "$dir/proof.log" || tail -n 1 "$dir/proof.log")"
    fi
}

# CPU seconds of a run folder's simulation and of its proof
cpu_seconds() {
    tail -q -n 1 "$@" 2>/dev/null | awk '{ cpu += $1 + $2 } END { printf "%.1f", cpu }'
}

passed=0
failed=0
known=0
declare -A waived=([decoder]=0 [post-processor]=0)
for id in "${ids[@]}"; do
    where="${row_file[$id]}:${row_line[$id]}"
    key="${row_test[$id]}.${row_seedname[$id]}.${row_build[$id]}"
    if [[ -z ${row_seed[$id]} ]]; then
        result="test ${row_test[$id]} not listed for build ${row_build[$id]}"
    elif [[ -z ${row_applied[$id]} ]]; then
        result="line gone"
    elif [[ $(outcome "$work/base.$key" "${row_test[$id]}") != survived ]]; then
        result="baseline of $key fails"
    else
        [[ ${row_applied[$id]} != "${row_line[$id]}" ]] && where="$where (now line ${row_applied[$id]})"
        result=$(outcome "$work/$id" "${row_test[$id]}")
    fi
    verdict=$(verdict_field "$id" 2)
    reason=$(verdict_field "$id" 4)
    ok=0
    if [[ $result == killed ]]; then
        ok=1
        [[ $verdict == equivalent ]] && { result="killed, yet marked equivalent"; ok=0; }
        if [[ $verdict == control ]]; then
            if [[ $(proof_result "$work/$id") == "not equivalent"* ]]; then
                result="killed, and eqy finds it $(proof_result "$work/$id")"
            else
                result="killed, but its control proof did not fail: $(proof_result "$work/$id")"
                ok=0
            fi
        fi
    elif [[ $result == survived ]]; then
        case $verdict in
            equivalent)
                proof=$(proof_result "$work/$id")
                if [[ $proof == "every partition"* ]]; then
                    result="equivalent, $proof"
                    ok=1
                else
                    result="survived, marked equivalent, $proof"
                fi
                ;;
            waived)
                block=decoder
                [[ ${row_build[$id]} == osd* ]] && block=post-processor
                waived[$block]=$((waived[$block] + 1))
                if [[ -z $reason || $reason == - ]]; then result="survived, waived without a reason"
                elif (( waived[$block] > waiver_limit )); then
                    result="survived, waived past the limit of $waiver_limit for the $block"
                else
                    result="waived: $reason"
                    ok=1
                fi
                ;;
            open)
                if [[ -z $reason || $reason == - ]]; then result="survived, open without a reason"
                else
                    result="survived, known issue: $reason"
                    known=$((known + 1))
                    ok=2
                fi
                ;;
            "") result="survived with no verdict" ;;
            *) result="survived with no test, proof or waiver ($verdict)" ;;
        esac
    fi
    if (( ok == 1 )); then passed=$((passed + 1)); elif (( ok == 0 )); then failed=$((failed + 1)); fi
    spent="${row_test[$id]}.${row_seedname[$id]}:${row_build[$id]} $(cpu_seconds "$work/$id/sim.time") s CPU"
    [[ -f $work/$id/proof.time ]] && spent="$spent, proof $(cpu_seconds "$work/$id/proof.time") s CPU"
    printf '%s %s %s (%s)\n' "$id" "$where" "$result" "$spent"
done
sims=$(find "$work" -maxdepth 2 -name sim.time -exec tail -q -n 1 {} + | awk '{ cpu += $1 + $2 } END { printf "%.1f", cpu / 60 }')
proofs=$(find "$work" -maxdepth 2 -name proof.time -exec tail -q -n 1 {} + | awk '{ cpu += $1 + $2 } END { printf "%.1f", cpu / 60 }')
echo "run time $(( $(date +%s) - start )) s on $jobs jobs, simulations $sims and proofs $proofs CPU minutes"
echo "waivers used: ${waived[decoder]} of $waiver_limit in the decoder's rows, ${waived[post-processor]} of $waiver_limit in the post-processor's"
echo "$known known survivors"
echo "$passed passed, $failed failed"
(( failed == 0 ))
