+incdir+rtl/include
rtl/ajk_corr.v
rtl/ajk_boxplus.v
rtl/ajk_maxstar.v
rtl/ajk_shift.v
rtl/ajk_reset_sync.v
rtl/ajk_ram_sp.v
rtl/ajk_host_regs.v
rtl/ajk_host_commit_rules.v
rtl/ajk_host_commit_passes.v
rtl/ajk_host_commit_shifts.v
rtl/ajk_host_commit.v
rtl/ajk_host_input.v
rtl/ajk_host_output.v
rtl/ajk_host.v
rtl/ajk_seq_unpack.v
rtl/ajk_seq_beat.v
rtl/ajk_seq_osc.v
rtl/ajk_seq.v
rtl/ajk_msg.v
rtl/ajk_cnu.v
rtl/ajk_clu_role.v
rtl/ajk_clu_exchange.v
rtl/ajk_clu_pair.v
rtl/ajk_clu_engine.v
rtl/ajk_clu.v
rtl/ajk_vnu.v
rtl/ajk_out_check.v
rtl/ajk_out_pack.v
rtl/ajk_out.v
rtl/ajk_top.v
