[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include --top ajk_cnu -G LANES=1
prep -top ajk_cnu
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include --top ajk_cnu -G LANES=1
prep -top ajk_cnu
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# slot 0 is read only under the empty-fold flag of the same read
[match *]
gold-nomatch cnu_fs_rd
gate-nomatch cnu_fs_rd

# Only the emit stage's new message reads the register. The rest of the unit is proved as one
# partition.
[partition *]
merge /(?!cnu_em_new$).*/
amend cnu_f_empty_rd
amend cnu_emit_active
amend cnu_valid_rd

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 1

# Induction to depth 3 gives no answer on the new message, so it goes straight to pdr.
[strategy pdr]
use sby
engine abc scorr; pdr
pin ajk_cnu.cnu_em_new
