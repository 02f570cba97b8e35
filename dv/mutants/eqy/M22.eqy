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

# merged groups, none of which reads the word
merge [cv][ln]u_*
merge u_clu.clu_type_*
merge u_clu.clu_[a-su-z]*
merge u_clu.g_engine.*.u_engine.clu_[a-l]*
merge u_clu.g_engine.*.u_engine.clu_[m-z]*
merge u_clu.g_engine.*.u_engine.u_exchange.*
merge u_clu.g_engine.*.u_engine.u_pair.*
merge u_clu.g_engine.*.u_engine.u_prefix.g_behavioural.mem*
merge u_clu.g_engine.*.u_engine.u_role*
merge u_vnu.vnu_a[cl]*
merge u_vnu.vnu_[bcf]*
merge u_vnu.vnu_[gl]*
merge u_vnu.vnu_o*
merge u_vnu.vnu_r*
merge u_vnu.vnu_s*
merge u_vnu.vnu_[tv]*
merge u_vnu.vnu_we*
merge u_vnu.vnu_word_[swt]*
merge u_vnu.vnu_wr_[ep]*

# A one-step induction proves most partitions. The one that reads the unmatched register falls
# through to the deeper run, which reaches back to the load ahead of the valid bit.
[strategy comb]
use sby
engine smtbmc bitwuzla
depth 1

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3

[strategy pdr]
use sby
engine abc pdr
