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
# the beat counter is read only while a record is received
[match *]
gold-nomatch host_soft_beat_q
gate-nomatch host_soft_beat_q

[partition *]
amend host_soft_receiving_q

# the four registers that read the counter in one group, the rest in another
merge /(?!host_soft_(beat_out|col|data|error)_q$).*/
merge host_soft_beat_out_q,host_soft_col_q,host_soft_data_q,host_soft_error_q

[strategy smt1]
use sby
engine smtbmc bitwuzla
depth 1

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3

# the counter keeps its reset value until the first record, which no induction depth covers
[strategy pdr]
use sby
engine abc pdr
pin ajk_osd_host_soft.host_soft_data_q
