+incdir+rtl/include
+incdir+dv/model
dv/tb/ajk_tb_if.sv
dv/tb/ajk_tb_port_checker.sv
dv/osd/chain/tb_chain.sv
