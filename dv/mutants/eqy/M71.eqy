[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk_osd.f -I gold/rtl/include --top ajk_osd_sweep -G MAX_ROWS=16 -G MAX_COLS=32 -G MAX_SINGLES=8 -G MAX_LAMBDA=4
prep -top ajk_osd_sweep
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk_osd.f -I gate/rtl/include --top ajk_osd_sweep -G MAX_ROWS=16 -G MAX_COLS=32 -G MAX_SINGLES=8 -G MAX_LAMBDA=4
prep -top ajk_osd_sweep
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# the second index is loaded with the pair sweep's start and read only while it runs
# the second index is loaded with the pair sweep's start and read only while it runs
[match *]
gold-nomatch sweep_pair_second_q
gate-nomatch sweep_pair_second_q

[partition *]
amend sweep_pair_issue_q

# the registers that read the index in one group, the rest in another
merge /(?!sweep_(choose_pair|phase|pair_(first|index|issue|row|in_[a-z0-9_]+))_q$).*/
merge /sweep_(choose_pair|phase|pair_(first|index|issue|row|in_[a-z0-9_]+))_q/

[strategy smt1]
use sby
engine smtbmc bitwuzla
depth 1

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3

# the index keeps its reset value until the first job, which no induction depth covers
[strategy pdr]
use sby
engine abc pdr
pin ajk_osd_sweep.sweep_pair_first_q
