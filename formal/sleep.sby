# The engine never sleeps while sleep is disallowed or a wake cause is
# pending, proved by induction
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS rbl_psm_pkg.sv rbl_psm_engine.sv rbl_psm_formal_sleep.sv --top rbl_psm_formal_sleep
prep -top rbl_psm_formal_sleep
check -assert

[files]
../rtl/rbl_psm_pkg.sv
../rtl/rbl_psm_engine.sv
rbl_psm_formal_sleep.sv
