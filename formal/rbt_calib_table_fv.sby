[tasks]
prove
cover

[options]
timeout 7200
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DRBT_COARSE_W=11 --blackboxed-module fakeram_512x8 -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_ram_1p.sv rbt_ram_macro.sv fakeram_512x8.sv rbt_fakeram_model.sv rbt_secded_enc.sv rbt_secded_dec.sv rbt_calib_table.sv rbt_calib_table_props.sv rbt_calib_table_fv.sv --top rbt_calib_table_fv
setundef -undriven -anyseq
prep -top rbt_calib_table_fv
flatten
setattr -unset keep
setattr -unset dont_touch
opt_merge -share_all
opt_clean
delete t:fakeram_512x8
setundef -undriven -anyseq
opt_clean
prove: select -set keep rbt_calib_table_fv/u_props.* rbt_calib_table_fv/NoFold rbt_calib_table_fv/gen_bank*.OnePortUser rbt_calib_table_fv/gen_change*.ChangeNearNow
prove: chformal -assert -remove rbt_calib_table_fv/t:$check @keep %d

[files]
rtl/rbt_assert.svh
rtl/rbt_pkg.sv
rtl/rbt_tmr_reg.sv
rtl/rbt_ram_1p.sv
rtl/rbt_ram_macro.sv
dv/models/fakeram_512x8.sv
dv/models/rbt_fakeram_model.sv
rtl/rbt_secded_enc.sv
rtl/rbt_secded_dec.sv
rtl/rbt_calib_table.sv
formal/rbt_calib_table_props.sv
formal/rbt_calib_table_fv.sv
