# The grant scheduler's hold flag is high in every cycle of a burst, proved by
# induction on the grant scheduler with a grant depth of 4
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
prove: read_slang -DSYNTHESIS rbl_psm_pkg.sv rbl_psm_ram_1r1w.sv rbl_psm_grant_sched.sv rbl_psm_formal_burst_hold.sv --top rbl_psm_formal_burst_hold
cover: read_slang -DSYNTHESIS -DCOUNTED_TIME rbl_psm_pkg.sv rbl_psm_ram_1r1w.sv rbl_psm_grant_sched.sv rbl_psm_formal_burst_hold.sv --top rbl_psm_formal_burst_hold
prep -top rbl_psm_formal_burst_hold
memory_map
setundef -undriven -zero w:$memory*
opt_clean
check -assert

[files]
../rtl/rbl_psm_pkg.sv
../rtl/rbl_psm_ram_1r1w.sv
../rtl/rbl_psm_grant_sched.sv
rbl_psm_formal_burst_hold.sv
