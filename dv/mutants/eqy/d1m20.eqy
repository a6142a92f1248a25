# Mutant d1m20: the estimator's outlier count resets to all ones. The count is
# read only by a classification outside reload mode. The reload request resets
# high and every abort raises it again, so the first strobe taken after a reset
# or an abort is classified in reload mode, which clears the count. An abort
# clears the count as well, and its reset value therefore never reaches a read.
# Every net is matched by name except the count and its increment, which differ
# until that first clear, and the reset flop of the harness. Because a matched
# net enters a partition as a free input, the sequencer state, the strobe take,
# the reload request and the reload-mode flag are grouped with the two
# registers that read the count (the lock flag and the re-initialization
# event). That partition carries both counts, and the others read the
# sequencer as matched nets. The unit's reset net is matched too, so the
# partitions take it as a free input and the proof holds for any reset
# sequence. The bits of each net are proved together to keep the number of
# partitions small. The unit has the sizes of the default build.

[gold]
read_slang -D SYNTHESIS gold/rbl_psm_pkg.sv gold/rbl_psm_serial_mult.sv gold/rbl_psm_serial_div.sv gold/rbl_psm_estimator.sv dv/mutants/eqy/rbl_psm_estimator_from_reset.sv
prep -flatten -top rbl_psm_estimator_from_reset

[gate]
read_slang -D SYNTHESIS rtl/rbl_psm_pkg.sv rtl/rbl_psm_serial_mult.sv rtl/rbl_psm_serial_div.sv rtl/rbl_psm_estimator.sv dv/mutants/eqy/rbl_psm_estimator_from_reset.sv
prep -flatten -top rbl_psm_estimator_from_reset

[match *]
gold-nomatch started
gold-nomatch u_unit.outlier_run_r
gold-nomatch u_unit.outlier_run_next

[collect *]
group u_unit.state_r,u_unit.take,u_unit.need_reload_r,u_unit.reload_mode_r,u_unit.lock_r,u_unit.ev_reinit_r
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
