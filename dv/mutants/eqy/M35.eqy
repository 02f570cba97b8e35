[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include --top ajk_host_commit -G LANES=12 -G CLU_ENGINES=1
prep -top ajk_host_commit
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d w:u_rules.*_bad %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include --top ajk_host_commit -G LANES=12 -G CLU_ENGINES=1
prep -top ajk_host_commit
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d w:u_rules.*_bad %d

# The first row's slot fields are reloaded in the type slot step and read only after it. The
# rule checks' flags stay matched, so that the flag of the share check alone carries the
# register into the partition of the rule flags.
[match *]
gold-nomatch u_rules.host_commit_type_row1_slots_q
gate-nomatch u_rules.host_commit_type_row1_slots_q
gold-nomatch u_rules.host_commit_type_share_bad
gate-nomatch u_rules.host_commit_type_share_bad

[partition *]
amend host_commit_state_q

[strategy sat]
use sat
depth 5
timeout 10

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3
timeout 120

[strategy pdr]
use sby
engine abc pdr
