[tasks]
order
order_full
progress
cover
cover_small

[options]
order: mode prove
order_full: mode prove
order_full: depth 2
progress: mode prove
cover: mode cover
cover: depth 30
cover_small: mode cover
cover_small: depth 30

[engines]
order: abc pdr
# pdr proves each assertion alone, without the pair checker's invariants, and gave no answer
# on the result order in ten CPU minutes, so that proof is by induction.
order_full: smtbmc bitwuzla
progress: abc pdr
cover: smtbmc yices
cover_small: smtbmc yices

[script]
order: read_slang -I. ajk_reset_sync.v ajk_ram_sp.v ajk_osd_host_regs.v ajk_osd_host_synd.v ajk_osd_host_soft.v ajk_osd_host_result.v ajk_osd_host.v ajk_osd_seq.v ajk_osd_order.v ajk_osd_out.v ajk_osd_top.v ajk_osd_top_props.sv ajk_osd_pair_props.sv ajk_osd_pair_formal.sv --top ajk_osd_pair_formal
order_full: read_slang -I. ajk_reset_sync.v ajk_ram_sp.v ajk_osd_host_regs.v ajk_osd_host_synd.v ajk_osd_host_soft.v ajk_osd_host_result.v ajk_osd_host.v ajk_osd_seq.v ajk_osd_order.v ajk_osd_out.v ajk_osd_top.v ajk_osd_top_props.sv ajk_osd_pair_checker.sv ajk_osd_pair_props.sv ajk_osd_pair_formal.sv --top ajk_osd_pair_formal
progress: read_slang -I. ajk_reset_sync.v ajk_ram_sp.v ajk_osd_host_regs.v ajk_osd_host_synd.v ajk_osd_host_soft.v ajk_osd_host_result.v ajk_osd_host.v ajk_osd_seq.v ajk_osd_order.v ajk_osd_out.v ajk_osd_top.v ajk_osd_top_props.sv ajk_osd_pair_props.sv ajk_osd_pair_formal.sv --top ajk_osd_pair_formal -G MAX_ROWS=4
cover_small: read_slang -I. ajk_reset_sync.v ajk_ram_sp.v ajk_osd_host_regs.v ajk_osd_host_synd.v ajk_osd_host_soft.v ajk_osd_host_result.v ajk_osd_host.v ajk_osd_seq.v ajk_osd_order.v ajk_osd_out.v ajk_osd_top.v ajk_osd_top_props.sv ajk_osd_pair_props.sv ajk_osd_pair_formal.sv --top ajk_osd_pair_formal -G MAX_ROWS=4
cover: read_slang -I. ajk_reset_sync.v ajk_ram_sp.v ajk_osd_host_regs.v ajk_osd_host_synd.v ajk_osd_host_soft.v ajk_osd_host_result.v ajk_osd_host.v ajk_osd_seq.v ajk_osd_order.v ajk_osd_out.v ajk_osd_top.v ajk_osd_top_props.sv ajk_osd_pair_props.sv ajk_osd_pair_formal.sv --top ajk_osd_pair_formal
prep -top ajk_osd_pair_formal
flatten
# The core is cut here, so the chain's data and SOLVED are left to the chain's proof and to simulation.
chformal -remove c:*.osd_top_chain_* c:*.osd_top_solved_*
order: chformal -remove c:*.osd_top_*_bound c:*.osd_top_result_has_* c:*.osd_top_*_in_order c:*.osd_top_queues_bounded
order_full: chformal -remove c:*.osd_top_* c:*.osd_top_result_has_* c:*.osd_top_*_in_order c:*.osd_top_queues_bounded %u %u %d
progress: chformal -remove c:*.osd_top_* c:*.osd_top_*_bound %d
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/ajk_reset_sync.v
../../rtl/ajk_ram_sp.v
../../rtl/ajk_osd_host_regs.v
../../rtl/ajk_osd_host_synd.v
../../rtl/ajk_osd_host_soft.v
../../rtl/ajk_osd_host_result.v
../../rtl/ajk_osd_host.v
../../rtl/ajk_osd_seq.v
../../rtl/ajk_osd_order.v
../../rtl/ajk_osd_out.v
../../rtl/ajk_osd_top.v
../../rtl/include/ajk_osd_defs.vh
../../rtl/checkers/ajk_osd_top_props.sv
../../rtl/checkers/ajk_osd_pair_checker.sv
ajk_osd_pair_props.sv
ajk_osd_pair_formal.sv
