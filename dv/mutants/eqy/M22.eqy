[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include gold/dv/mutants/eqy/ajk_clu_emit_formal.sv --top ajk_clu_emit_formal -G LANES=1 -G CLU_ENGINES=1
prep -top ajk_clu_emit_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include gate/dv/mutants/eqy/ajk_clu_emit_formal.sv --top ajk_clu_emit_formal -G LANES=1 -G CLU_ENGINES=1
prep -top ajk_clu_emit_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# the variable unit takes the emit word only with the emit valid bit
[match *]
gold-nomatch *clu_em_post_word
gate-nomatch *clu_em_post_word

[partition *]
amend *clu_em_valid

[strategy sat]
use sat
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
