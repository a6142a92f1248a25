# Mutant d1m11: the failure type follows the head request in every cycle
# without a failure, instead of being taken only at a failure. A failure needs
# the head in its waiting state, and no path into that state changes the head's
# type, so the type taken one cycle before the failure is the same. The engine
# reads the failure type only with the failure strobe, and the harness shows it
# only then. Only the ports and the output register are matched, so the whole
# unit of both designs runs in one proof from reset.

[gold]
read_slang -D SYNTHESIS gold/rbl_psm_pkg.sv gold/rbl_psm_negotiation.sv dv/mutants/eqy/rbl_psm_negotiation_from_reset.sv
prep -flatten -top rbl_psm_negotiation_from_reset

[gate]
read_slang -D SYNTHESIS rtl/rbl_psm_pkg.sv rtl/rbl_psm_negotiation.sv dv/mutants/eqy/rbl_psm_negotiation_from_reset.sv
prep -flatten -top rbl_psm_negotiation_from_reset

[match *]
nodefault
gold-match i_*
gold-match o_all

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
