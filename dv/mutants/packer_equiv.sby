[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -I. rbt_pkg.sv rbt_tmr_reg.sv rbt_packer.sv rbt_packer_gate.sv packer_equiv.sv --top packer_equiv
setundef -undriven -anyseq
prep -top packer_equiv
flatten
setattr -unset keep
setattr -unset dont_touch
opt_clean

[files]
rbt_assert.svh
rbt_pkg.sv
rbt_tmr_reg.sv
rbt_packer.sv
rbt_packer_gate.sv
packer_equiv.sv
