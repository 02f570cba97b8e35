+incdir+rtl/include
rtl/ajk_reset_sync.v
rtl/ajk_ram_sp.v
rtl/ajk_osd_host.v
rtl/ajk_osd_host_regs.v
rtl/ajk_osd_host_commit.v
rtl/ajk_osd_host_synd.v
rtl/ajk_osd_host_soft.v
rtl/ajk_osd_host_result.v
rtl/ajk_osd_seq.v
rtl/ajk_osd_order.v
rtl/ajk_osd_colgen_vec.v
rtl/ajk_osd_colgen.v
rtl/ajk_osd_elim_stage.v
rtl/ajk_osd_elim.v
rtl/ajk_osd_sweep_tree.v
rtl/ajk_osd_sweep.v
rtl/ajk_osd_out.v
rtl/ajk_osd_top.v
