# A forced-wake flag reaches active-held and the power requests within the
# latency of the specification, proved by induction over the grant scheduler,
# engine and sequencer with four domains and a grant depth of 4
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
read_slang -DSYNTHESIS rbl_psm_pkg.sv rbl_psm_sync_bit.sv rbl_psm_ram_1r1w.sv rbl_psm_grant_sched.sv rbl_psm_engine.sv rbl_psm_sequencer.sv rbl_psm_formal_pmu.sv rbl_psm_formal_forced.sv --top rbl_psm_formal_forced
prep -top rbl_psm_formal_forced
memory_map
setundef -undriven -zero w:$memory*
opt_clean
check -assert

[files]
../rtl/rbl_psm_pkg.sv
../rtl/rbl_psm_sync_bit.sv
../rtl/rbl_psm_ram_1r1w.sv
../rtl/rbl_psm_grant_sched.sv
../rtl/rbl_psm_engine.sv
../rtl/rbl_psm_sequencer.sv
rbl_psm_formal_pmu.sv
rbl_psm_formal_forced.sv
