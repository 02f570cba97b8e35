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

# The three registers that take the error code with the done strobe (the enable bit, the error
# field and the write response) are merged into one partition. The rest is the same logic in
# both copies and is merged into a few more, because every partition costs a solver start.
merge u_regs.host_regs_enable_q,u_regs.host_regs_error_q,u_regs.host_regs_wr_bresp_q
merge cfg_*,host_abort_*,s_axil_*
merge u_regs.host_regs_rd_*
merge u_regs.host_regs_slot_q,u_regs.host_regs_type_q,u_regs.host_regs_weight_q,u_regs.host_regs_prior_q
merge /u_regs\.host_regs_(?!enable_q$|error_q$|wr_bresp_q$|rd_|slot_q$|type_q$|weight_q$|prior_q$).*/
merge u_commit.cfg_*
merge u_commit.host_commit_*
merge u_commit.u_rules.host_commit_type_*,u_commit.u_rules.host_commit_pair_*
merge /u_commit\.u_rules\.host_commit_(?!type_|pair_).*/
merge u_commit.u_passes.*
merge u_commit.u_shifts.*

# one-step induction, then pdr for the flags' readers
[strategy smt]
use sby
engine smtbmc bitwuzla
depth 1

[strategy pdr]
use sby
engine abc pdr
