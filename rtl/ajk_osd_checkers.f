+incdir+rtl/include
rtl/checkers/ajk_osd_top_checker.sv
rtl/checkers/ajk_osd_colgen_checker.sv
rtl/checkers/ajk_osd_elim_checker.sv
rtl/checkers/ajk_osd_seq_checker.sv
rtl/checkers/ajk_osd_order_checker.sv
rtl/checkers/ajk_osd_host_checker.sv
rtl/checkers/ajk_osd_sweep_checker.sv
rtl/checkers/ajk_osd_out_checker.sv
rtl/checkers/ajk_osd_top_props.sv
rtl/checkers/ajk_osd_pair_checker.sv
