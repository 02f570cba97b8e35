[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include --top ajk_clu_pair -G LANES=1
prep -top ajk_clu_pair
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include --top ajk_clu_pair -G LANES=1
prep -top ajk_clu_pair
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# the word register is read only with its valid bit
[match *]
gold-nomatch clu_pair_word_x1
gate-nomatch clu_pair_word_x1

# Only the stage x2 registers read the word register. The rest of the unit is proved as one
# partition.
[partition *]
merge /(?!clu_pair_(word_x2|neg_va_x2|neg_vb_x2|neg_w_x2)$).*/
amend clu_pair_valid_x1

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3

[strategy pdr]
use sby
engine abc scorr; pdr
