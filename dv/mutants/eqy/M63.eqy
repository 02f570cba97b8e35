[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk_osd.f -I gold/rtl/include --top ajk_osd_host_soft
prep -top ajk_osd_host_soft
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk_osd.f -I gate/rtl/include --top ajk_osd_host_soft
prep -top ajk_osd_host_soft
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# the beat counter is read only while a record is received
[match *]
gold-nomatch host_soft_beat_q
gate-nomatch host_soft_beat_q

[partition *]
amend host_soft_receiving_q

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
