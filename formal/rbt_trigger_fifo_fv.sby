[tasks]
prove
bmc
bmc_data
cover

[options]
timeout 7200
prove: mode prove
bmc: mode bmc
bmc: depth 18
bmc_data: mode bmc
bmc_data: depth 11
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: abc bmc3
bmc_data: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_trigger_sweep.sv rbt_trigger_fifo.sv rbt_trigger_fifo_props.sv rbt_trigger_fifo_fv.sv --top rbt_trigger_fifo_fv
bmc: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_trigger_sweep.sv rbt_trigger_fifo.sv rbt_trigger_fifo_props.sv rbt_trigger_fifo_fv.sv --top rbt_trigger_fifo_fv
bmc_data: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_trigger_sweep.sv rbt_trigger_fifo.sv rbt_trigger_fifo_props.sv rbt_trigger_fifo_fv.sv --top rbt_trigger_fifo_fv
cover: read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 -DRBT_EXPIRY_TICKS=256 -DRBT_TRIG_FIFO_DEPTH=4 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_ram_1p.sv rbt_ram_macro.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_trigger_sweep.sv rbt_trigger_fifo.sv rbt_trigger_fifo_props.sv rbt_trigger_fifo_fv.sv --top rbt_trigger_fifo_fv
setundef -undriven -anyseq
prep -top rbt_trigger_fifo_fv
flatten
setattr -unset keep
setattr -unset dont_touch
opt_merge -share_all
opt_clean
prove: select -set keep rbt_trigger_fifo_fv/u_props.FillBounded rbt_trigger_fifo_fv/u_props.FullAtDepth
prove: chformal -assert -remove rbt_trigger_fifo_fv/t:$check @keep %d
bmc: select -set keep rbt_trigger_fifo_fv/u_props.gen_consumer*.EntriesHeldForConsumer rbt_trigger_fifo_fv/u_props.gen_consumer*.ValidOnlyWithEntry rbt_trigger_fifo_fv/u_props.gen_consumer*.NoEarlyExpiry rbt_trigger_fifo_fv/u_props.gen_consumer*.ExpiryInTime rbt_trigger_fifo_fv/u_props.gen_consumer*.ExpiredSticky
bmc: chformal -assert -remove rbt_trigger_fifo_fv/t:$check @keep %d
bmc_data: select -set keep rbt_trigger_fifo_fv/NoFalseError rbt_trigger_fifo_fv/u_props.gen_consumer*.EntryInOrder rbt_trigger_fifo_fv/u_props.gen_engine*.OldestExported
bmc_data: chformal -assert -remove rbt_trigger_fifo_fv/t:$check @keep %d

[files]
rtl/rbt_assert.svh
rtl/rbt_pkg.sv
rtl/rbt_tmr_reg.sv
rtl/rbt_ram_1p.sv
rtl/rbt_ram_macro.sv
rtl/rbt_secded_enc.sv
rtl/rbt_secded_dec.sv
rtl/rbt_trigger_sweep.sv
rtl/rbt_trigger_fifo.sv
formal/rbt_trigger_fifo_props.sv
formal/rbt_trigger_fifo_fv.sv
