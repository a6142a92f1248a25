# Mutant d1m11: the failure type follows the head request in every cycle
# without a failure, instead of being taken only at a failure. This is a proof
# on the unchanged negotiation unit. The harness keeps a copy of the register
# as the mutant writes it, from the unit's own failure flag and head type, and
# asserts that at every failure the copy already holds the head type that the
# unit takes. A failure needs the head in its waiting state, and no path into
# that state changes the head's type. Both designs then hold the same type in
# every cycle of the failure strobe, and the engine reads the failure type only
# with that strobe. The unit reads the register nowhere else.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS rbl_psm_pkg.sv rbl_psm_negotiation.sv rbl_psm_negotiation_fail_type.sv --top rbl_psm_negotiation_fail_type
prep -top rbl_psm_negotiation_fail_type

[files]
gold/rbl_psm_pkg.sv
gold/rbl_psm_negotiation.sv
dv/mutants/eqy/rbl_psm_negotiation_fail_type.sv
