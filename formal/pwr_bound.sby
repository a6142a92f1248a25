# Every power transition ends acknowledged or timed out within its bound (one
# leg within T + 1 cycles, a round trip within 2 T + 4), proved by induction
# with four domains of the minimum build, timeouts of up to 3 cycles and
# dropped acknowledgments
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
read_slang -DSYNTHESIS rbl_psm_pkg.sv rbl_psm_sync_bit.sv rbl_psm_sequencer.sv rbl_psm_formal_pmu.sv rbl_psm_formal_pwr_bound.sv --top rbl_psm_formal_pwr_bound
prep -top rbl_psm_formal_pwr_bound
check -assert

[files]
../rtl/rbl_psm_pkg.sv
../rtl/rbl_psm_sync_bit.sv
../rtl/rbl_psm_sequencer.sv
rbl_psm_formal_pmu.sv
rbl_psm_formal_pwr_bound.sv
