+incdir+rtl/include
rtl/checkers/ajk_beat_checker.sv
rtl/checkers/ajk_clu_checker.sv
rtl/checkers/ajk_cnu_checker.sv
rtl/checkers/ajk_host_checker.sv
rtl/checkers/ajk_msg_checker.sv
rtl/checkers/ajk_out_checker.sv
rtl/checkers/ajk_seq_checker.sv
rtl/checkers/ajk_vnu_checker.sv
