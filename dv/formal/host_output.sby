[tasks]
prove_soft
prove_no_soft
cover

[options]
prove_soft: mode prove
prove_no_soft: mode prove
cover: mode cover
cover: depth 20

[engines]
prove_soft: abc pdr
prove_no_soft: abc pdr
cover: smtbmc yices

[script]
prove_soft: read_slang -I. ajk_host_output.v ajk_host_output_props.sv ajk_host_output_formal.sv --top ajk_host_output_formal -G SOFT_OUTPUT_ENABLE=1
cover: read_slang -I. ajk_host_output.v ajk_host_output_props.sv ajk_host_output_formal.sv --top ajk_host_output_formal -G SOFT_OUTPUT_ENABLE=1
prove_no_soft: read_slang -I. ajk_host_output.v ajk_host_output_props.sv ajk_host_output_formal.sv --top ajk_host_output_formal -G SOFT_OUTPUT_ENABLE=0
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
