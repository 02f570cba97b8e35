[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk_osd.f -I gold/rtl/include gold/dv/mutants/eqy/ajk_osd_clist_formal.sv --top ajk_osd_clist_formal -G MAX_ROWS=16 -G MAX_COLS=32 -G MAX_SINGLES=8 -G MAX_LAMBDA=4
prep -top ajk_osd_clist_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk_osd.f -I gate/rtl/include gate/dv/mutants/eqy/ajk_osd_clist_formal.sv --top ajk_osd_clist_formal -G MAX_ROWS=16 -G MAX_COLS=32 -G MAX_SINGLES=8 -G MAX_LAMBDA=4
prep -top ajk_osd_clist_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d

# An entry's x exponent is cleared and written together with its valid bit, and the generator
# samples both in the same stage and drops every entry whose bit is low. The wrapper holds the
# reset low in the first cycle, and its register stays inside every partition that reads it.
[match *]
gold-nomatch formal_reset_done
gate-nomatch formal_reset_done

# the exponents and the generator's registers that carry them
gold-nomatch u_commit.cfg_clist_xexp
gate-nomatch u_commit.cfg_clist_xexp
gold-nomatch u_vec.colgen_vec_xexp_s2
gate-nomatch u_vec.colgen_vec_xexp_s2
gold-nomatch u_vec.colgen_vec_xexp_s3
gate-nomatch u_vec.colgen_vec_xexp_s3
gold-nomatch u_vec.colgen_vec_shift_row_s4
gate-nomatch u_vec.colgen_vec_shift_row_s4
gold-nomatch u_vec.colgen_vec_row_base_s5
gate-nomatch u_vec.colgen_vec_row_base_s5

[partition *]
amend u_commit.cfg_clist_valid
amend u_vec.colgen_vec_used_s2
amend u_vec.colgen_vec_used_s3
amend u_vec.colgen_vec_used_s4
amend u_vec.colgen_vec_used_s5
amend u_vec.colgen_vec_valid_q

# the generator's output alone, the rest in one group
merge /(?!u_vec\.colgen_vec_vec_s6$).*/

[strategy smt1]
use sby
engine smtbmc bitwuzla
depth 1

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 3

# The exponents outlive any induction depth, so the generator's output partition goes straight
# to pdr. scorr runs first and merges the signals that induction shows equal in both copies,
# which leaves pdr a far smaller problem.
[strategy pdr]
use sby
engine abc scorr; pdr
pin ajk_osd_clist_formal.u_vec.colgen_vec_vec_s6
