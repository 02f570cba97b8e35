+incdir+rtl/include
rtl/ajk_osd_elim_stage.v
rtl/ajk_osd_elim.v
rtl/checkers/ajk_osd_elim_checker.sv
dv/unit/osd_elim/tb_osd_elim_props.sv
dv/unit/osd_elim/tb_osd_elim.sv
