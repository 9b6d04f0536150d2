[tasks]
prove
prove_start
bmc_request
bmc_hit
cover
index_read
bmc_queue
bmc_export

[options]
timeout 7200
prove: mode prove
prove_start: mode prove
bmc_request: mode bmc
bmc_request: depth 20
bmc_hit: mode bmc
bmc_hit: depth 15
cover: mode cover
cover: depth 24
index_read: mode bmc
index_read: depth 16
bmc_queue: mode bmc
bmc_queue: depth 20
bmc_export: mode bmc
bmc_export: depth 11

[engines]
prove: abc pdr
prove_start: abc pdr
bmc_request: abc bmc3
bmc_hit: abc bmc3 -c
cover: smtbmc yices
index_read: smtbmc yices
bmc_queue: abc dc2; bmc3 -c
bmc_export: abc dc2; bmc3 -c

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_stream_env.sv rbt_l1_buffer_props.sv rbt_l1_ageout_fv.sv --top rbt_l1_ageout_fv
prove_start: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_stream_env.sv rbt_l1_buffer_props.sv rbt_l1_ageout_fv.sv --top rbt_l1_ageout_fv
bmc_request: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_stream_env.sv rbt_l1_buffer_props.sv rbt_l1_ageout_fv.sv --top rbt_l1_ageout_fv
bmc_hit: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_stream_env.sv rbt_l1_buffer_props.sv rbt_l1_ageout_fv.sv --top rbt_l1_ageout_fv
cover: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_stream_env.sv rbt_l1_buffer_props.sv rbt_l1_ageout_fv.sv --top rbt_l1_ageout_fv
index_read: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -DRBT_FV_INDEX_READ -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_stream_env.sv rbt_l1_buffer_props.sv rbt_l1_ageout_fv.sv --top rbt_l1_ageout_fv
bmc_queue: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -DRBT_FV_QUEUE -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_trigger_sweep.sv rbt_trigger_fifo.sv rbt_stream_env.sv rbt_l1_buffer_props.sv rbt_l1_ageout_fv.sv --top rbt_l1_ageout_fv
bmc_export: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -DRBT_FV_QUEUE -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_trigger_sweep.sv rbt_trigger_fifo.sv rbt_stream_env.sv rbt_l1_buffer_props.sv rbt_l1_ageout_fv.sv --top rbt_l1_ageout_fv
setundef -undriven -anyseq
prep -top rbt_l1_ageout_fv
flatten
setattr -unset keep
setattr -unset dont_touch
opt_merge -share_all
opt_clean
prove: select -set keep rbt_l1_ageout_fv/NoTmrError rbt_l1_ageout_fv/u_props.HeadStepsByOne rbt_l1_ageout_fv/u_props.TailInsideRing rbt_l1_ageout_fv/u_props.TailNotPastHead
prove: chformal -assert -remove rbt_l1_ageout_fv/t:$check @keep %d
prove_start: select -set keep rbt_l1_ageout_fv/u_props.FreedStartsAtFirstWatermark rbt_l1_ageout_fv/u_props.FreedNeverBack
prove_start: chformal -assert -remove rbt_l1_ageout_fv/t:$check @keep %d
bmc_request: select -set keep rbt_l1_ageout_fv/u_props.AgeoutSparesRequest rbt_l1_ageout_fv/u_props.FreedNotPastWatermark rbt_l1_ageout_fv/u_props.FreedNotPastIndex
bmc_request: chformal -assert -remove rbt_l1_ageout_fv/t:$check @keep %d
bmc_hit: select -set keep rbt_l1_ageout_fv/u_props.HeldHitInRing rbt_l1_ageout_fv/AgeoutEntryInRing rbt_l1_ageout_fv/SegmentNoOverflow rbt_l1_ageout_fv/FillWithinSegment
bmc_hit: chformal -assert -remove rbt_l1_ageout_fv/t:$check @keep %d
index_read: select -set keep rbt_l1_ageout_fv/AgeoutReadsIndexed
index_read: chformal -assert -remove rbt_l1_ageout_fv/t:$check @keep %d
bmc_queue: select -set keep rbt_l1_ageout_fv/AgeoutSparesQueued rbt_l1_ageout_fv/u_props.AgeoutSparesRequest
bmc_queue: chformal -assert -remove rbt_l1_ageout_fv/t:$check @keep %d
bmc_export: select -set keep rbt_l1_ageout_fv/QueuedStartExported
bmc_export: chformal -assert -remove rbt_l1_ageout_fv/t:$check @keep %d

[files]
rtl/rbt_assert.svh
rtl/rbt_pkg.sv
rtl/rbt_tmr_reg.sv
rtl/rbt_fifo.sv
rtl/rbt_ram_1p.sv
rtl/rbt_ram_macro.sv
rtl/rbt_secded_enc.sv
rtl/rbt_secded_dec.sv
rtl/rbt_l1_index.sv
rtl/rbt_l1_ageout.sv
rtl/rbt_l1_buffer.sv
rtl/rbt_trigger_sweep.sv
rtl/rbt_trigger_fifo.sv
formal/rbt_stream_env.sv
formal/rbt_l1_buffer_props.sv
formal/rbt_l1_ageout_fv.sv
