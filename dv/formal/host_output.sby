[tasks]
prove_soft: control
prove_no_soft: control
data_no_soft: data
soft_data
cover

[options]
control: mode prove
data: mode prove
soft_data: mode bmc
soft_data: depth 8
cover: mode cover
cover: depth 20

[engines]
control: abc pdr
data: abc pdr
soft_data: abc bmc3
cover: smtbmc yices

[script]
prove_soft: read_slang -I. ajk_host_output.v ajk_host_output_props.sv ajk_host_output_formal.sv --top ajk_host_output_formal -G SOFT_OUTPUT_ENABLE=1 -G CHECK_DATA=0
prove_no_soft: read_slang -I. ajk_host_output.v ajk_host_output_props.sv ajk_host_output_formal.sv --top ajk_host_output_formal -G SOFT_OUTPUT_ENABLE=0 -G CHECK_DATA=0
data_no_soft: read_slang -I. ajk_host_output.v ajk_host_output_props.sv ajk_host_output_formal.sv --top ajk_host_output_formal -G SOFT_OUTPUT_ENABLE=0 -G CHECK_DATA=1
soft_data: read_slang -I. ajk_host_output.v ajk_host_output_props.sv ajk_host_output_formal.sv --top ajk_host_output_formal -G SOFT_OUTPUT_ENABLE=1 -G CHECK_DATA=2
cover: read_slang -I. ajk_host_output.v ajk_host_output_props.sv ajk_host_output_formal.sv --top ajk_host_output_formal -G SOFT_OUTPUT_ENABLE=1 -G CHECK_DATA=0
prep -top ajk_host_output_formal
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/ajk_host_output.v
../../rtl/include/ajk_defs.vh
ajk_formal_env.svh
ajk_host_output_props.sv
ajk_host_output_formal.sv
