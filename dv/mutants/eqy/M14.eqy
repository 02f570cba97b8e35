[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include --top ajk_host_commit -G LANES=2 -G CLU_ENGINES=1
prep -top ajk_host_commit
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include --top ajk_host_commit -G LANES=2 -G CLU_ENGINES=1
prep -top ajk_host_commit
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# The slot check's valid bit is reloaded in every cycle, so its reset value lasts only for the
# first cycle after reset. In that cycle the slot fields, the history, the counts and the slot
# shifts still hold their reset values and the row's used bit is low, so their logic is added
# to the partitions that read the bit.
[match *]
gold-nomatch u_rules.host_commit_slot_check_valid_q
gate-nomatch u_rules.host_commit_slot_check_valid_q

[partition *]
amend u_rules.host_commit_slot_check_row_used_q
amend u_rules.host_commit_slot_check_k_q
amend u_rules.host_commit_slot_check_bcol_q
amend u_rules.host_commit_slot_check_x_q
amend u_rules.host_commit_slot_check_y_q
amend u_rules.host_commit_history_q
amend u_rules.host_commit_row_column_count_q
amend cfg_fold2
amend cfg_slot_word_off
amend cfg_slot_group_rot

# The readers of the valid bit (the rule flags, the history, both column counts and the slot
# shifts) are merged into one partition. The rest is the same logic in both copies and is merged
# into a few more, because every partition costs a solver start.
merge host_commit_fail_q,u_rules.host_commit_history_q,u_rules.host_commit_row_column_count_q,u_rules.host_commit_column_count_q,u_shifts.cfg_slot_group_rot,u_shifts.cfg_slot_word_off
merge cfg_*
merge u_passes.*
merge u_shifts.cfg_type_*,u_shifts.cfg_lane_j,u_shifts.host_*
merge host_regs_*
merge host_commit_[^f]*
merge u_rules.host_commit_[^chr]*

# two-step induction, then pdr
[strategy smt]
use sby
engine smtbmc bitwuzla
depth 2

[strategy pdr]
use sby
engine abc pdr
