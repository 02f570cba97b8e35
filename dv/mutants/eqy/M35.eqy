[gold]
read_slang --dir-prefix gold/ -f gold/rtl/ajk.f -I gold/rtl/include gold/dv/mutants/eqy/ajk_commit_rules_formal.sv --top ajk_commit_rules_formal
prep -top ajk_commit_rules_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d w:u_rules.host_commit_share_hit %d

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/ajk.f -I gate/rtl/include gate/dv/mutants/eqy/ajk_commit_rules_formal.sv --top ajk_commit_rules_formal
prep -top ajk_commit_rules_formal
flatten
memory
rename -hide w:* t:$*ff* %x:+[Q] t:$*ff* %d %d x:* %d w:u_rules.host_commit_share_hit %d

# A share hit reads the first row's slot fields only below the second row's weight, which is
# reset to zero and loaded in the same type slot step as the fields. The share step shifts the
# fields, and the commit unit never runs it in the same cycle as the type slot step. The hits
# stay match points, so that each partition holds one of them.
[match *]
gold-nomatch u_rules.host_commit_type_row1_slots_q
gate-nomatch u_rules.host_commit_type_row1_slots_q
gold-nomatch u_rules.host_commit_type_weight2_q
gate-nomatch u_rules.host_commit_type_weight2_q

# The slot, type and geometry checks hold neither unmatched register and are proved in three
# merged partitions. The share hits and the type slot flag read the unmatched registers and stay
# on their own, because pdr takes minutes once they are merged.
[partition *]
merge /(u_rules\.)?host_commit_(slot|history|column_count|row_column_count).*/
merge /(u_rules\.)?host_commit_(type_(?!slots_bad)|pair|delta|named).*/
merge /(u_rules\.)?host_commit_(area|lift|half|fold1|shape|column_total|row_total|size|storage|plain).*/

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 1

# Induction cannot prove a hit, because the share step shifts the differing fields into new
# states for as long as the weight stays zero. The hits go straight to pdr.
[strategy pdr]
use sby
engine abc scorr; pdr
pin ajk_commit_rules_formal.host_commit_type_slots_bad
pin ajk_commit_rules_formal.u_rules.host_commit_share_hit.0
pin ajk_commit_rules_formal.u_rules.host_commit_share_hit.1
pin ajk_commit_rules_formal.u_rules.host_commit_share_hit.2
pin ajk_commit_rules_formal.u_rules.host_commit_share_hit.3
pin ajk_commit_rules_formal.u_rules.host_commit_share_hit.4
pin ajk_commit_rules_formal.u_rules.host_commit_share_hit.5
pin ajk_commit_rules_formal.u_rules.host_commit_share_hit.6
pin ajk_commit_rules_formal.u_rules.host_commit_share_hit.7
