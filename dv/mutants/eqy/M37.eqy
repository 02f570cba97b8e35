[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include gold/dv/mutants/eqy/ajk_syndrome_path.sv --top ajk_syndrome_path
prep -top ajk_syndrome_path
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include gate/dv/mutants/eqy/ajk_syndrome_path.sv --top ajk_syndrome_path
prep -top ajk_syndrome_path
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# the input unit clears every bit past the last check, and the check count is held from a
# packet's first beat until its job is taken
[match *]
gold-nomatch cfg_rows
gate-nomatch cfg_rows

[partition *]
amend host_job_valid
amend seq_job_take
amend host_input_receiving
amend host_input_full
amend s_axis_synd_tready
amend u_input.host_input_syndrome_q
amend u_input.host_input_receiving_q
amend u_input.host_input_full_q
amend u_input.host_input_beat_q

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
