#!/usr/bin/env bash
# Draws mutant lines from the RTL units and appends their rows to mutants.tsv.
# Usage: draw.sh COUNT SEED_NAME   (half the rows from control units, half from datapath units)
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:?count}
seed_name=${2:?seed name}
table=dv/mutants/mutants.tsv

control_files=$(ls rtl/ajk_host*.v rtl/ajk_seq*.v)
datapath_files=$(ls rtl/ajk_msg*.v rtl/ajk_vnu*.v rtl/ajk_cnu*.v rtl/ajk_clu*.v rtl/ajk_out*.v)

# OPERATORS, tried in this order from a position chosen by the line number
operators=(
    ' == | != '
    ' != | == '
    ' && | || '
    ' || | && '
    ' + | - '
    ' - | + '
    "1'b1|1'b0"
    "1'b0|1'b1"
    ' < | <= '
    ' > | >= '
    ' >>> | >> '
    ' & | | '
    ' ? | ? !'
)

# CANDIDATE LINES: logic only, no declarations, comments or assertions
candidates() {
    grep -nE "(assign |<=|=)" $1 /dev/null \
        | grep -vE ':[0-9]+:\s*(//|input|output|wire|reg|localparam|parameter|integer|genvar|`)' \
        | grep -vE 'assert|cover|\$display' \
        | grep -E " == | != | && | \|\| | \+ | - |1'b1|1'b0| < | > | >>> | & | \? "
}

mutate() {
    local text=$1 number=$2 index op from to
    for ((step = 0; step < ${#operators[@]}; step++)); do
        index=$(( (number + step) % ${#operators[@]} ))
        op=${operators[$index]}
        from=${op%%|*}
        to=${op#*|}
        if [[ "$text" == *"$from"* ]]; then
            printf '%s\t%s\n' "$from" "${text/"$from"/"$to"}"
            return 0
        fi
    done
    return 1
}

# TEST that each unit's mutants run against
catching_test() {
    case $1 in
        rtl/ajk_host_commit*) echo commit_rules ;;
        rtl/ajk_host_regs*)   echo register_access ;;
        rtl/ajk_host_input*)  echo packet_errors ;;
        rtl/ajk_clu*)         echo cluster_one_type ;;
        *)                    echo decode_gross ;;
    esac
}

seed_stream() { yes "$seed_name" | head -c 1000000; }

[[ -f $table ]] || printf 'id\tfile\tline\told\tnew\ttest\n' > "$table"

for pool in control datapath; do
    next_id=$(( $(wc -l < "$table") ))
    files=${pool}_files
    candidates "${!files}" | shuf -n $((count / 2)) --random-source=<(seed_stream "$pool") \
    | while IFS= read -r hit; do
        file=${hit%%:*}
        rest=${hit#*:}
        number=${rest%%:*}
        text=${rest#*:}
        result=$(mutate "$text" "$number") || continue
        new=${result#*$'\t'}
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$number" "$text" "$new" "$(catching_test "$file")" >> "$table"
        next_id=$((next_id + 1))
    done
done
