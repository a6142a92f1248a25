# While the inputs hold still, power requests only move to their wanted levels
# and never stand still for longer than the gap bound, proved by induction
# with three domains (PLL, RX, TX) and timeouts of up to 1 cycle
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
read_slang -DSYNTHESIS rbl_psm_pkg.sv rbl_psm_sync_bit.sv rbl_psm_sequencer.sv rbl_psm_formal_pmu.sv rbl_psm_formal_progress.sv --top rbl_psm_formal_progress
prep -top rbl_psm_formal_progress
check -assert

[files]
../rtl/rbl_psm_pkg.sv
../rtl/rbl_psm_sync_bit.sv
../rtl/rbl_psm_sequencer.sv
rbl_psm_formal_pmu.sv
rbl_psm_formal_progress.sv
