[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk_osd.f -I gold/rtl/include --top ajk_osd_host -G MAX_ROWS=16 -G MAX_COLS=32 -G MAX_SINGLES=8 -G MAX_LAMBDA=4
prep -top ajk_osd_host
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk_osd.f -I gate/rtl/include --top ajk_osd_host -G MAX_ROWS=16 -G MAX_COLS=32 -G MAX_SINGLES=8 -G MAX_LAMBDA=4
prep -top ajk_osd_host
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# the register unit looks at the done strobe only while a CTRL write waits for its commit
[match *]
gold-nomatch *host_commit_done_q
gate-nomatch *host_commit_done_q

[partition *]
amend *host_regs_wr_state_q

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
