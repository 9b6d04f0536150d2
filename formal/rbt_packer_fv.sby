[tasks]
prove
cover

[options]
timeout 7200
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_packer.sv rbt_packer_fv.sv --top rbt_packer_fv
setundef -undriven -anyseq
prep -top rbt_packer_fv
flatten
setattr -unset keep
setattr -unset dont_touch
opt_merge -share_all
opt_clean

[files]
rtl/rbt_assert.svh
rtl/rbt_pkg.sv
rtl/rbt_tmr_reg.sv
rtl/rbt_packer.sv
formal/rbt_packer_fv.sv
