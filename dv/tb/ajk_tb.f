+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
dv/tb/ajk_tb_if.sv
dv/tb/ajk_tb_pkg.sv
dv/tb/ajk_tb_port_checker.sv
dv/tb/tb.sv
