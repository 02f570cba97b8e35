[tasks]
prove_plain: safety
prove_cluster: safety
prove_fold2: safety
progress_plain: progress
progress_cluster: progress
progress_fold2: progress
beats_plain: beats
beats_cluster: beats
beats_fold2: beats
cover_plain: cover
cover_cluster: cover
cover_fold2: cover

[options]
safety: mode prove
progress: mode prove
beats: mode bmc
beats: depth 48
cover: mode cover
cover_plain: depth 40
cover_cluster: depth 48
cover_fold2: depth 40

[engines]
safety: abc pdr
progress: abc pdr
beats: abc bmc3
cover: smtbmc yices

[script]
prove_plain: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=0 -G CHECK_PROGRESS=0
prove_cluster: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=1 -G CHECK_PROGRESS=0
prove_fold2: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=2 -G CHECK_PROGRESS=0
progress_plain: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=0 -G CHECK_PROGRESS=1
progress_cluster: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=1 -G CHECK_PROGRESS=1
progress_fold2: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=2 -G CHECK_PROGRESS=1
beats_plain: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=0 -G CHECK_PROGRESS=2
beats_cluster: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=1 -G CHECK_PROGRESS=2
beats_fold2: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=2 -G CHECK_PROGRESS=2
cover_plain: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=0 -G CHECK_PROGRESS=0
cover_cluster: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=1 -G CHECK_PROGRESS=0
cover_fold2: read_slang -I. ajk_seq_unpack.v ajk_seq_beat.v ajk_seq_osc.v ajk_seq.v ajk_seq_props.sv ajk_seq_formal.sv --top ajk_seq_formal -G CONFIG=2 -G CHECK_PROGRESS=0
prep -top ajk_seq_formal
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/ajk_seq_unpack.v
../../rtl/ajk_seq_beat.v
../../rtl/ajk_seq_osc.v
../../rtl/ajk_seq.v
../../rtl/include/ajk_defs.vh
ajk_formal_env.svh
ajk_seq_props.sv
ajk_seq_formal.sv
