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

# The fault is in combinational logic between matched registers, so the whole unit is one
# partition.
[partition *]
merge *

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 1

[strategy pdr]
use sby
engine abc pdr
