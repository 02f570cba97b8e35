[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. ajk_osd_elim_stage.v ajk_osd_elim.v ajk_osd_elim_props.sv ajk_osd_elim_formal.sv --top ajk_osd_elim_formal
prep -top ajk_osd_elim_formal
flatten
opt -fast
setundef -anyseq

[files]
../../rtl/ajk_osd_elim_stage.v
../../rtl/ajk_osd_elim.v
../../rtl/include/ajk_osd_defs.vh
ajk_formal_env.svh
ajk_osd_elim_props.sv
ajk_osd_elim_formal.sv
