+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/osd
dv/tb/ajk_tb_if.sv
dv/osd/ajk_osd_tb_pkg.sv
dv/osd/ajk_osd_tb_port_checker.sv
dv/osd/tb_osd.sv
