# Mutant d1m15: the oscillator watchdog's good-tick run resets to all ones. The
# run is read only while the watchdog holds its fault, and while it does not the
# run clears in every cycle. The fault flag resets low, so the run is cleared
# one cycle after reset, before anything reads it. Every port and register is
# matched by name except the run and its increment, the fault flag and the
# reset flop of the harness, which both designs keep inside the proof.

[gold]
read_slang -D SYNTHESIS gold/rbl_psm_pkg.sv gold/rbl_psm_timebase_main.sv dv/mutants/eqy/rbl_psm_timebase_main_from_reset.sv
prep -flatten -top rbl_psm_timebase_main_from_reset

[gate]
read_slang -D SYNTHESIS rtl/rbl_psm_pkg.sv rtl/rbl_psm_timebase_main.sv dv/mutants/eqy/rbl_psm_timebase_main_from_reset.sv
prep -flatten -top rbl_psm_timebase_main_from_reset

[match *]
gold-nomatch started
gold-nomatch u_unit.good_run_r
gold-nomatch u_unit.good_run_inc
gold-nomatch u_unit.osc_stop_r

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
