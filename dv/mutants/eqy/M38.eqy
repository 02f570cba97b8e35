[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include gold/dv/mutants/eqy/ajk_host_config_formal.sv gold/dv/mutants/eqy/ajk_cpass_formal.sv --top ajk_cpass_formal -G LANES=4 -G CLU_ENGINES=1
prep -top ajk_cpass_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include gate/dv/mutants/eqy/ajk_host_config_formal.sv gate/dv/mutants/eqy/ajk_cpass_formal.sv --top ajk_cpass_formal -G LANES=4 -G CLU_ENGINES=1
prep -top ajk_cpass_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# Every commit clears the second rows at its start, and no job is taken before a commit has
# started, so the rows are read only once both copies hold the same table. The two rows'
# registers and their compare stay unmatched.
[match *]
gold-nomatch *cfg_cpass_row2
gate-nomatch *cfg_cpass_row2
gold-nomatch *seq_beat_cpass_two_rows_q
gate-nomatch *seq_beat_cpass_two_rows_q

# The cursor registers that read the rows get the control path from reset to the first job
# (commit sequence, enable, syndrome input, job state and beat generator state). Everything
# else is merged by unit to keep the partition count low.
[partition *]
merge /[^.]*/
merge /u_config\.u_regs\..*/
merge /u_config\.u_commit\..*/
merge /u_input\..*/
merge /u_seq\.g_osc\..*/
merge /(?!u_seq\.u_beat\.seq_(beat_(armed|cpass|first_iter|gap|kind|pass|row|side|slot|word)_cur|beat_iter_done|rd_tag)$)u_seq\.u_beat\..*/
merge /u_seq\.seq_.*/
amend u_seq.u_beat.seq_beat_active_cur,u_seq.seq_state,u_input.host_input_full_q,u_input.host_input_receiving_q,u_config.u_regs.host_regs_enable_q,u_config.u_commit.host_commit_done_q,u_config.u_commit.host_commit_state_q,s_axis_synd_tready,seq_job_start,seq_done_valid,seq_flood_swap,seq_layer_end,seq_snapshot,seq_chk_start,seq_rd_valid /u_seq\.u_beat\.seq_(beat_(armed|cpass|first_iter|gap|kind|pass|row|side|slot|word)_cur|beat_iter_done|rd_tag)/

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3

# Induction cannot see that the rows differ only before the first commit, so the cursor
# partitions go straight to pdr. Signal correspondence first merges the registers that the
# two copies share, which takes pdr on the pass cursor from over a minute to seconds.
[strategy pdr]
use sby
engine abc scorr; pdr
pin ajk_cpass_formal.u_seq.u_beat.seq_beat_armed_cur
pin ajk_cpass_formal.u_seq.u_beat.seq_beat_cpass_cur
pin ajk_cpass_formal.u_seq.u_beat.seq_beat_first_iter_cur
pin ajk_cpass_formal.u_seq.u_beat.seq_beat_gap_cur
pin ajk_cpass_formal.u_seq.u_beat.seq_beat_kind_cur
pin ajk_cpass_formal.u_seq.u_beat.seq_beat_pass_cur
pin ajk_cpass_formal.u_seq.u_beat.seq_beat_row_cur
pin ajk_cpass_formal.u_seq.u_beat.seq_beat_side_cur
pin ajk_cpass_formal.u_seq.u_beat.seq_beat_slot_cur
pin ajk_cpass_formal.u_seq.u_beat.seq_beat_word_cur
pin ajk_cpass_formal.u_seq.u_beat.seq_beat_iter_done
pin ajk_cpass_formal.u_seq.u_beat.seq_rd_tag
