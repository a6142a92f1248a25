# Mutant d1m20: the estimator's outlier count resets to all ones. This is a
# proof on the unchanged unit that the reset value of the count is never read,
# so any reset value gives the same behaviour. The count is read only by a
# classification outside reload mode. The first strobe after a reset or an
# abort is taken in reload mode, whose classification clears the count, and an
# abort clears it too. The harness flags the clears, checks that each one
# leaves the count at zero, and asserts that no read comes before the first
# clear since reset. The unit has the sizes of the default build.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS rbl_psm_pkg.sv rbl_psm_serial_mult.sv rbl_psm_serial_div.sv rbl_psm_estimator.sv rbl_psm_estimator_outlier_run.sv --top rbl_psm_estimator_outlier_run
prep -top rbl_psm_estimator_outlier_run

[files]
gold/rbl_psm_pkg.sv
gold/rbl_psm_serial_mult.sv
gold/rbl_psm_serial_div.sv
gold/rbl_psm_estimator.sv
dv/mutants/eqy/rbl_psm_estimator_outlier_run.sv
