+incdir+rtl/include
+incdir+dv/formal
dv/formal/ajk_host_input_props.sv
dv/formal/ajk_host_output_props.sv
dv/formal/ajk_seq_props.sv
dv/formal/ajk_formal_bind.sv
