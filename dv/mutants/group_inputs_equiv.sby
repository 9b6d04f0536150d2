[options]
mode prove
depth 16
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -I. rbt_pkg.sv rbt_reg_pkg.sv rbt_tmr_reg.sv rbt_group_inputs.sv rbt_group_inputs_gate.sv group_inputs_equiv.sv --top group_inputs_equiv
setundef -undriven -anyseq
prep -top group_inputs_equiv
flatten
setattr -unset keep
setattr -unset dont_touch
opt_clean

[files]
rbt_assert.svh
rbt_pkg.sv
rbt_reg_pkg.sv
rbt_tmr_reg.sv
rbt_group_inputs.sv
rbt_group_inputs_gate.sv
group_inputs_equiv.sv
