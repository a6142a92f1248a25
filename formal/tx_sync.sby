# Transmitter requests follow registered receiver sync, proved by induction
# with four domains (PLL, RX and two TX) and free acknowledgments and timeouts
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
read_slang -DSYNTHESIS rbl_psm_pkg.sv rbl_psm_sync_bit.sv rbl_psm_sequencer.sv rbl_psm_formal_tx_sync.sv --top rbl_psm_formal_tx_sync
prep -top rbl_psm_formal_tx_sync
check -assert

[files]
../rtl/rbl_psm_pkg.sv
../rtl/rbl_psm_sync_bit.sv
../rtl/rbl_psm_sequencer.sv
rbl_psm_formal_tx_sync.sv
