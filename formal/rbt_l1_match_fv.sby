[tasks]
prove
bmc_once
bmc_hit
bmc_stop
bmc_loss
bmc_error
bmc_start
cover

[options]
timeout 7200
prove: mode prove
prove: depth 4
bmc_once: mode bmc
bmc_once: depth 17
bmc_hit: mode bmc
bmc_hit: depth 14
bmc_stop: mode bmc
bmc_stop: depth 16
bmc_loss: mode bmc
bmc_loss: depth 16
bmc_error: mode bmc
bmc_error: depth 14
bmc_start: mode bmc
bmc_start: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
bmc_once: abc bmc3 -c
bmc_hit: abc bmc3 -c
bmc_stop: abc bmc3 -c
bmc_loss: abc bmc3 -c
bmc_error: abc bmc3 -c
bmc_start: abc bmc3 -c
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -DRBT_FRAG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_match_engine.sv rbt_stream_env.sv rbt_match_props.sv rbt_l1_match_fv.sv --top rbt_l1_match_fv
bmc_once: read_slang -DSYNTHESIS -DFORMAL -DRBT_FV_NARROW -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -DRBT_FRAG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_match_engine.sv rbt_stream_env.sv rbt_match_props.sv rbt_l1_match_fv.sv --top rbt_l1_match_fv
bmc_hit: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -DRBT_FRAG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_match_engine.sv rbt_stream_env.sv rbt_match_props.sv rbt_l1_match_fv.sv --top rbt_l1_match_fv
bmc_stop: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -DRBT_FRAG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_match_engine.sv rbt_stream_env.sv rbt_match_props.sv rbt_l1_match_fv.sv --top rbt_l1_match_fv
bmc_loss: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -DRBT_FRAG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_match_engine.sv rbt_stream_env.sv rbt_match_props.sv rbt_l1_match_fv.sv --top rbt_l1_match_fv
bmc_error: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -DRBT_FRAG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_match_engine.sv rbt_stream_env.sv rbt_match_props.sv rbt_l1_match_fv.sv --top rbt_l1_match_fv
bmc_start: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -DRBT_FRAG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_match_engine.sv rbt_stream_env.sv rbt_match_props.sv rbt_l1_match_fv.sv --top rbt_l1_match_fv
cover: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_RING_DEPTH=8 -DRBT_INDEX_DEPTH=8 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -DRBT_FRAG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_fifo.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_l1_index.sv rbt_l1_ageout.sv rbt_l1_buffer.sv rbt_match_engine.sv rbt_stream_env.sv rbt_match_props.sv rbt_l1_match_fv.sv --top rbt_l1_match_fv
setundef -undriven -anyseq
prep -top rbt_l1_match_fv
flatten
setattr -unset keep
setattr -unset dont_touch
opt_merge -share_all
opt_clean
prove: select -set keep rbt_l1_match_fv/u_props.StatusAtPop rbt_l1_match_fv/u_props.StatusCount rbt_l1_match_fv/u_props.StatusTag rbt_l1_match_fv/u_props.FragmentTag rbt_l1_match_fv/u_props.FragmentOnlyForRequest rbt_l1_match_fv/u_props.ReadsCounted rbt_l1_match_fv/u_props.ReadsOnlyInReadState rbt_l1_match_fv/u_props.RequestHeldByEngine rbt_l1_match_fv/u_props.BusyOnlyForHits rbt_l1_match_fv/u_props.CountFollowsFragments rbt_l1_match_fv/u_props.TagFollowsPops rbt_l1_match_fv/u_props.ReadsAfterReach rbt_l1_match_fv/ReachEndHeld rbt_l1_match_fv/WaitEndsPastReach rbt_l1_match_fv/ReadsPastReach
prove: chformal -assert -remove rbt_l1_match_fv/t:$check @keep %d
bmc_once: select -set keep rbt_l1_match_fv/u_props.HitInWindowSentOnce
bmc_once: chformal -assert -remove rbt_l1_match_fv/t:$check @keep %d
bmc_hit: select -set keep rbt_l1_match_fv/u_props.HitAtMostOnce rbt_l1_match_fv/u_props.HitOutsideWindowNotSent rbt_l1_match_fv/u_props.FragmentInsideWindow rbt_l1_match_fv/u_props.FragmentsInOrder rbt_l1_match_fv/u_props.FragmentsWithinReach rbt_l1_match_fv/u_props.HitFieldsCorrected
bmc_hit: chformal -assert -remove rbt_l1_match_fv/t:$check @keep %d
bmc_stop: select -set keep rbt_l1_match_fv/u_props.ReadsAfterReach rbt_l1_match_fv/u_props.ReadsEndAtReach rbt_l1_match_fv/u_props.FragmentKeyBeforeReach
bmc_stop: chformal -assert -remove rbt_l1_match_fv/t:$check @keep %d
bmc_loss: select -set keep rbt_l1_match_fv/u_props.LossInReachFlagged
bmc_loss: chformal -assert -remove rbt_l1_match_fv/t:$check @keep %d
bmc_error: select -set keep rbt_l1_match_fv/NoFalseError
bmc_error: chformal -assert -remove rbt_l1_match_fv/t:$check @keep %d
bmc_start: select -set keep rbt_l1_match_fv/BehindFreedFlagged rbt_l1_match_fv/HeldNotFlagged
bmc_start: chformal -assert -remove rbt_l1_match_fv/t:$check @keep %d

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
rtl/rbt_match_engine.sv
formal/rbt_stream_env.sv
formal/rbt_match_props.sv
formal/rbt_l1_match_fv.sv
