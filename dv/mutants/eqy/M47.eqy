[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include --top ajk_vnu -G LANES=1
prep -top ajk_vnu
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include --top ajk_vnu -G LANES=1
prep -top ajk_vnu
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# both copies elaborate to the same netlist
[partition *]
merge vnu_[a-l]*
merge vnu_[m-z]*

[strategy comb]
use sby
engine smtbmc bitwuzla
depth 1

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3

[strategy pdr]
use sby
engine abc pdr
