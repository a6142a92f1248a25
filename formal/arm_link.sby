# The engine asks for an arm only once the main side of the timebase has its
# flag up, proved by induction on the engine, the main side of the timebase and
# the estimator
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS rbl_psm_pkg.sv rbl_psm_engine.sv rbl_psm_timebase_main.sv rbl_psm_serial_mult.sv rbl_psm_serial_div.sv rbl_psm_estimator.sv rbl_psm_formal_arm_link.sv --top rbl_psm_formal_arm_link
prep -top rbl_psm_formal_arm_link
check -assert

[files]
../rtl/rbl_psm_pkg.sv
../rtl/rbl_psm_engine.sv
../rtl/rbl_psm_timebase_main.sv
../rtl/rbl_psm_serial_mult.sv
../rtl/rbl_psm_serial_div.sv
../rtl/rbl_psm_estimator.sv
rbl_psm_formal_arm_link.sv
