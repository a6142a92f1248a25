# Negotiation holds one request in flight and one pending, sends nothing twice
# and loses nothing, proved by induction with retry limits of up to 2 and
# retry intervals of up to 2 frames
[tasks]
prove
fair
cover

[options]
prove: mode prove
fair: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
fair: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS rbl_psm_pkg.sv rbl_psm_negotiation.sv rbl_psm_formal_negotiation.sv --top rbl_psm_formal_negotiation
fair: read_slang -DSYNTHESIS -DFAIR rbl_psm_pkg.sv rbl_psm_negotiation.sv rbl_psm_formal_negotiation.sv --top rbl_psm_formal_negotiation
cover: read_slang -DSYNTHESIS rbl_psm_pkg.sv rbl_psm_negotiation.sv rbl_psm_formal_negotiation.sv --top rbl_psm_formal_negotiation
prep -top rbl_psm_formal_negotiation
check -assert

[files]
../rtl/rbl_psm_pkg.sv
../rtl/rbl_psm_negotiation.sv
rbl_psm_formal_negotiation.sv
