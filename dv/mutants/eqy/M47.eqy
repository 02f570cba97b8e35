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

[strategy sat]
use sat
depth 2
timeout 10

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3
timeout 120

[strategy pdr]
use sby
engine abc pdr
