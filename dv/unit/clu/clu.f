+incdir+rtl/include
+incdir+dv/model
rtl/ajk_corr.v
rtl/ajk_boxplus.v
rtl/ajk_maxstar.v
rtl/ajk_shift.v
rtl/ajk_ram_sp.v
rtl/ajk_clu_role.v
rtl/ajk_clu_pair.v
rtl/ajk_clu_exchange.v
rtl/ajk_clu_engine.v
rtl/ajk_clu.v
rtl/checkers/ajk_clu_checker.sv
dv/unit/clu/tb_clu.sv
