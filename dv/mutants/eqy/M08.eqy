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

# every run starts from reset, and the tag stays with the partitions that read it
[match *]
gold-nomatch formal_started
gate-nomatch formal_started
gold-nomatch u_input.host_input_tag_q
gate-nomatch u_input.host_input_tag_q

# a packet's first beat loads the tag, and the sequencer reads it only when it takes the job
[partition *]
amend seq_job_take
amend s_axis_synd_tready
amend host_input_receiving
amend host_input_full
amend u_input.host_input_receiving_q
amend u_input.host_input_full_q

# the tag and the check words alone, the rest in one group
merge /(?!seq_job_(tag|words)$).*/

[strategy smt1]
use sby
engine smtbmc bitwuzla
depth 1

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3

# The tag keeps its reset value until the first packet, which no induction depth covers. The
# check words are the same unpack logic in both copies, and pdr proves them faster.
[strategy pdr]
use sby
engine abc pdr
pin ajk_syndrome_path.seq_job_tag
pin ajk_syndrome_path.seq_job_words
