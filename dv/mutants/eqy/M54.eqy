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
# the register unit looks at the done strobe only while a CTRL write waits for its commit
[match *]
gold-nomatch *host_commit_done_q
gate-nomatch *host_commit_done_q

[partition *]
amend *host_regs_wr_state_q

# The register unit's groups hold the strobe. Several small groups are proved faster than one
# large one.
merge cfg_*
merge u_commit.cfg_*
merge u_commit.host_commit_*
merge /(?!u_regs\.|s_axis_soft_tready$|cfg_|u_commit\.(cfg|host_commit)_).*/
merge u_regs.host_regs_slot_q,u_regs.host_regs_cost_q
merge u_regs.host_regs_wr_*,u_regs.host_regs_rd_*
merge /u_regs\.host_regs_(?!slot_q$|cost_q$|wr_|rd_).*|s_axis_soft_tready/

# the groups without the strobe
[strategy smt1]
use sby
engine smtbmc bitwuzla
depth 1
noapply ajk_osd_host.u_regs.host_regs_slot_q
noapply ajk_osd_host.u_regs.host_regs_rd_rdata_q
noapply ajk_osd_host.u_regs.host_regs_byp_count_q

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3

[strategy pdr]
use sby
engine abc pdr
