[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include --top ajk_seq_unpack -G LANES=4
prep -top ajk_seq_unpack
flatten
rename -hide w:* x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include --top ajk_seq_unpack -G LANES=4
prep -top ajk_seq_unpack
flatten
rename -hide w:* x:* %d

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3

[strategy pdr]
use sby
engine abc pdr
