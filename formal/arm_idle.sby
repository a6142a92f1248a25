# The engine asks for an arm only while the timebase has no arm in progress,
# proved by induction on the engine and the main side of the timebase
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS rbl_psm_pkg.sv rbl_psm_engine.sv rbl_psm_timebase_main.sv rbl_psm_formal_arm_idle.sv --top rbl_psm_formal_arm_idle
prep -top rbl_psm_formal_arm_idle
check -assert

[files]
../rtl/rbl_psm_pkg.sv
../rtl/rbl_psm_engine.sv
../rtl/rbl_psm_timebase_main.sv
rbl_psm_formal_arm_idle.sv
