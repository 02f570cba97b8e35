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

# the type flag is read only in the type check and share steps, which every commit enters
# through the type fetch step that reloads it
[match *]
gold-nomatch u_rules.host_commit_type_used_q
gate-nomatch u_rules.host_commit_type_used_q

[partition *]
amend host_commit_state_q

# Only the rule flags and the named rows read the type flag. The rest is the same logic in both
# copies and is merged into a few partitions, because every partition costs a solver start.
merge cfg_*
merge u_passes.*
merge u_shifts.*
merge host_regs_*
merge host_commit_[dels]*
merge u_rules.host_commit_[a-mo-z]*

# one-step induction, then pdr for the flag's readers
[strategy smt]
use sby
engine smtbmc bitwuzla
depth 1

[strategy pdr]
use sby
engine abc pdr
