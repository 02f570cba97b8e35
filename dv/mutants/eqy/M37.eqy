[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include gold/dv/mutants/eqy/ajk_syndrome_path.sv --top ajk_syndrome_path
prep -top ajk_syndrome_path
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d w:u_unpack.seq_unpack_checks_in %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include gate/dv/mutants/eqy/ajk_syndrome_path.sv --top ajk_syndrome_path
prep -top ajk_syndrome_path
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d w:u_unpack.seq_unpack_checks_in %d

# every run starts from reset
[match *]
gold-nomatch formal_started
gate-nomatch formal_started

# the input unit clears every bit past the last check, and the check count is held from a
# packet's first beat until its job is taken
[partition *]
amend cfg_rows
amend seq_job_take
amend s_axis_synd_tready
amend host_input_receiving
amend host_input_full
amend u_input.host_input_syndrome_q
amend u_input.host_input_receiving_q
amend u_input.host_input_full_q
amend u_input.host_input_beat_q

# the masked check bits and the check words alone, the rest in one group
merge /(?!u_unpack\.seq_unpack_checks_in$|seq_job_words$).*/

[strategy smt1]
use sby
engine smtbmc bitwuzla
depth 1

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3

# k-induction cannot show that the bits past the last check stay zero while a job waits, so the
# masked check bits go to pdr alone. The check words are the same unpack logic in both copies,
# and pdr proves them faster.
[strategy pdr]
use sby
engine abc scorr; pdr
pin ajk_syndrome_path.u_unpack.seq_unpack_checks_in
pin ajk_syndrome_path.seq_job_words
