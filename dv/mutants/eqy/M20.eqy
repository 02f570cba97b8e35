[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include gold/dv/mutants/eqy/ajk_clu_entry_formal.sv --top ajk_clu_entry_formal -G LANES=1 -G CLU_ENGINES=2
prep -top ajk_clu_entry_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include gate/dv/mutants/eqy/ajk_clu_entry_formal.sv --top ajk_clu_entry_formal -G LANES=1 -G CLU_ENGINES=2
prep -top ajk_clu_entry_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# the variable unit takes the emit entries only with the emit valid bit
[match *]
gold-nomatch *clu_em_entry
gate-nomatch *clu_em_entry

[partition *]
amend *clu_em_valid

# sat runs out of time on the posterior arrays and the write message, which smt proves
[strategy sat]
use sat
noapply ajk_clu_entry_formal.u_vnu.vnu_array0
noapply ajk_clu_entry_formal.u_vnu.vnu_array1
noapply ajk_clu_entry_formal.u_vnu.vnu_wr_msg
depth 5
timeout 10

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3
timeout 120

[strategy pdr]
use sby
engine abc pdr
