[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include gold/dv/mutants/eqy/ajk_host_config_formal.sv --top ajk_host_config_formal
prep -top ajk_host_config_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include gate/dv/mutants/eqy/ajk_host_config_formal.sv --top ajk_host_config_formal
prep -top ajk_host_config_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# every commit clears the rule flags at its start, and the register file reads them only with
# the done strobe
[match *]
gold-nomatch u_commit.host_commit_fail_q
gate-nomatch u_commit.host_commit_fail_q

[partition *]
amend u_commit.host_commit_state_q
amend u_commit.host_commit_done_q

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
