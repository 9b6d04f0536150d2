[tasks]
prove
cover

[options]
timeout 7200
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -I. rbt_pkg.sv rbt_reg_pkg.sv rbt_tmr_reg.sv rbt_time_phase.sv rbt_time_base.sv rbt_stream_framer.sv rbt_frame_props.sv rbt_framer_props.sv rbt_stream_framer_fv.sv --top rbt_stream_framer_fv
setundef -undriven -anyseq
prep -top rbt_stream_framer_fv
flatten
setattr -unset keep
setattr -unset dont_touch
opt_merge -share_all
opt_clean
prove: select -set keep rbt_stream_framer_fv/u_frame_props.* rbt_stream_framer_fv/u_framer_props.* rbt_stream_framer_fv/FrameInsideSpill rbt_stream_framer_fv/BoundariesInStep rbt_stream_framer_fv/NowFollowsCount rbt_stream_framer_fv/ConfigInRange rbt_stream_framer_fv/ClosedInBlock rbt_stream_framer_fv/NoMarkInBlock rbt_stream_framer_fv/JumpInBlock rbt_stream_framer_fv/EndedMarksGone
prove: chformal -assert -remove rbt_stream_framer_fv/t:$check @keep %d
select -set ahead w:u_time_base.ahead_q w:u_time_base.ahead_copy_q %u %ci1 c:* %i
delete @ahead
setundef -undriven -anyseq
opt_clean

[files]
rtl/rbt_assert.svh
rtl/rbt_pkg.sv
rtl/rbt_reg_pkg.sv
rtl/rbt_tmr_reg.sv
rtl/rbt_time_phase.sv
rtl/rbt_time_base.sv
rtl/rbt_stream_framer.sv
formal/rbt_frame_props.sv
formal/rbt_framer_props.sv
formal/rbt_stream_framer_fv.sv
