# The engine never hands negotiation a request of the type already offered or
# in flight, proved by induction on the two units connected as in the top level
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS rbl_psm_pkg.sv rbl_psm_engine.sv rbl_psm_negotiation.sv rbl_psm_formal_handover.sv --top rbl_psm_formal_handover
prep -top rbl_psm_formal_handover
check -assert

[files]
../rtl/rbl_psm_pkg.sv
../rtl/rbl_psm_engine.sv
../rtl/rbl_psm_negotiation.sv
rbl_psm_formal_handover.sv
