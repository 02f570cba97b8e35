#!/usr/bin/env bash
# Draws mutant lines from the RTL units and appends their rows to mutants.tsv.
# Usage: draw.sh COUNT SEED_NAME [CONTROL_COUNT] [BLOCK]
# Half the rows come from control units and half from datapath units, unless CONTROL_COUNT
# gives the control share, so that a table that lost rows can be brought back to even halves.
# BLOCK is decoder (the default) or osd, the post-processor.
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:?count}
seed_name=${2:?seed name}
block=${4:-decoder}
table=dv/mutants/mutants.tsv

# Shared arithmetic modules count as datapath. The RAM wrapper, the reset synchronizer and the
# top-level wiring are left out. The post-processor's order banks count as control, because
# most of their lines steer the banks and the issue.
case $block in
    decoder)
        control_files=$(ls rtl/ajk_host*.v rtl/ajk_seq*.v)
        datapath_files=$(ls rtl/ajk_msg*.v rtl/ajk_shift.v rtl/ajk_vnu*.v rtl/ajk_cnu*.v \
            rtl/ajk_boxplus.v rtl/ajk_maxstar.v rtl/ajk_corr.v rtl/ajk_clu*.v rtl/ajk_out*.v) ;;
    osd)
        control_files=$(ls rtl/ajk_osd_host*.v rtl/ajk_osd_seq*.v rtl/ajk_osd_order*.v)
        datapath_files=$(ls rtl/ajk_osd_colgen*.v rtl/ajk_osd_elim*.v rtl/ajk_osd_sweep*.v \
            rtl/ajk_osd_out*.v) ;;
    *)
        echo "unknown block $block"; exit 1 ;;
esac

# OPERATORS as old@new, tried in this order from a position chosen by the line number
operators=(
    ' == @ != '
    ' != @ == '
    ' && @ || '
    ' || @ && '
    ' + @ - '
    ' - @ + '
    "1'b1@1'b0"
    "1'b0@1'b1"
    ' < @ <= '
    ' > @ >= '
    ' >>> @ >> '
    ' & @ | '
    ' ? @ ? !'
)

# CANDIDATE LINES: logic only, no declarations, loop headers, comments or assertions, with an
# operator in the code before any trailing comment. Lines already in the table are skipped.
candidates() {
    local file number text code
    grep -nE "=" $1 /dev/null | while IFS= read -r hit; do
        file=${hit%%:*}
        number=${hit#*:}
        number=${number%%:*}
        text=${hit#*:*:}
        code=${text%%//*}
        [[ $code =~ ^[[:space:]]*(input|output|wire|reg|localparam|parameter|integer|genvar|for[[:space:]]*\(|\`) ]] && continue
        [[ $code =~ (assert|cover|\$display) ]] && continue
        [[ $code =~ (\ ==\ |\ !=\ |\ \&\&\ |\ \|\|\ |\ \+\ |\ -\ |1\'b1|1\'b0|\ \<\ |\ \>\ |\ \>\>\>\ |\ \&\ |\ \?\ ) ]] || continue
        [[ -n ${drawn["$file:$number"]:-} || -n ${drawn_text["$file:$text"]:-} ]] && continue
        printf '%s:%s:%s\n' "$file" "$number" "$text"
    done
}

# The first operator found in the code part, from the line's own starting point
mutate() {
    local text=$1 number=$2 code comment index op from to
    code=${text%%//*}
    comment=${text:${#code}}
    for ((step = 0; step < ${#operators[@]}; step++)); do
        index=$(( (number + step) % ${#operators[@]} ))
        op=${operators[$index]}
        from=${op%%@*}
        to=${op#*@}
        if [[ "$code" == *"$from"* ]]; then
            printf '%s%s\n' "${code/"$from"/"$to"}" "$comment"
            return 0
        fi
    done
    return 1
}

# TEST that each unit's mutants run against, refined by hand in the table before the first run
catching_test() {
    case $1 in
        rtl/ajk_osd_host_commit*) echo commit_rules:osd_small ;;
        rtl/ajk_osd_host_regs*)   echo reg_access:osd_small ;;
        rtl/ajk_osd_host_synd*)   echo packet_errors:osd_small ;;
        rtl/ajk_osd_host_soft*)   echo packet_errors:osd_small ;;
        rtl/ajk_osd_host_result*) echo output_backpressure:osd_small ;;
        rtl/ajk_osd_seq*)         echo pairing_recovery:osd_small ;;
        rtl/ajk_osd_order*)       echo order_ties:osd_small ;;
        rtl/ajk_osd_*)            echo decode_random_codes:osd_small ;;
        rtl/ajk_host_commit*) echo commit_rules ;;
        rtl/ajk_host_regs*)   echo reg_access ;;
        rtl/ajk_host_input*)  echo packet_errors ;;
        rtl/ajk_host_output*) echo output_backpressure ;;
        rtl/ajk_host.v)       echo stress ;;
        rtl/ajk_clu*)         echo cluster_one_type ;;
        *)                    echo decode_gross ;;
    esac
}

# Named random source for shuf
seed_stream() { yes "$seed_name/$1" | head -c 1000000; }

[[ -f $table ]] || printf 'id\tfile\tline\told\tnew\ttest\n' > "$table"
# A row's line may have moved since its draw, so its text is matched as well as its number.
declare -A drawn=() drawn_text=()
while IFS=$'\t' read -r id file number old _; do
    drawn["$file:$number"]=$id
    drawn_text["$file:$old"]=$id
done < <(tail -n +2 "$table")

control_count=${3:-$(( count - count / 2 ))}
(( control_count <= count )) || { echo "control count above the total"; exit 1; }
datapath_count=$(( count - control_count ))
for pool in control datapath; do
    next_id=$(awk -F'\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > last) last = n } END { print last + 1 }' "$table")
    files=${pool}_files
    pool_count=${pool}_count
    candidates "${!files}" | shuf -n "${!pool_count}" --random-source=<(seed_stream "$pool") \
    | while IFS= read -r hit; do
        file=${hit%%:*}
        rest=${hit#*:}
        number=${rest%%:*}
        text=${rest#*:}
        new=$(mutate "$text" "$number")
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$number" "$text" "$new" \
            "$(catching_test "$file")" >> "$table"
        next_id=$((next_id + 1))
    done
done
