[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. ajk_host_input.v ajk_host_input_props.sv ajk_host_input_formal.sv --top ajk_host_input_formal
prep -top ajk_host_input_formal

[files]
../../rtl/ajk_host_input.v
../../rtl/include/ajk_defs.vh
ajk_formal_env.svh
ajk_host_input_props.sv
ajk_host_input_formal.sv
