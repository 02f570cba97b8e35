[tasks]
own
values
cover

[options]
own: mode prove
values: mode prove
cover: mode cover
values: depth 12
cover: depth 24

[engines]
own: abc pdr
values: smtbmc yices
cover: smtbmc yices

[script]
own: read_slang -I. ajk_vnu.v ajk_vnu_props.sv ajk_vnu_formal.sv --top ajk_vnu_formal
values: read_slang -I. ajk_vnu.v ajk_vnu_props.sv ajk_vnu_formal.sv --top ajk_vnu_formal -D AJK_VNU_CHECK_DATA=1
cover: read_slang -I. ajk_vnu.v ajk_vnu_props.sv ajk_vnu_formal.sv --top ajk_vnu_formal
prep -top ajk_vnu_formal
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/ajk_vnu.v
../../rtl/include/ajk_defs.vh
ajk_formal_env.svh
ajk_vnu_props.sv
ajk_vnu_formal.sv
