# Mutant d1m21: the divider's step count resets to all ones. The count is read
# only while the divider is busy, and busy rises only with a start, which loads
# the count. Only the ports, the output register and the datapath registers are
# matched, so the control registers of both designs run in one proof from reset.

[gold]
read_slang -D SYNTHESIS gold/rbl_psm_serial_div.sv dv/mutants/eqy/rbl_psm_serial_div_from_reset.sv
prep -flatten -top rbl_psm_serial_div_from_reset

[gate]
read_slang -D SYNTHESIS rtl/rbl_psm_serial_div.sv dv/mutants/eqy/rbl_psm_serial_div_from_reset.sv
prep -flatten -top rbl_psm_serial_div_from_reset

[match *]
nodefault
gold-match i_*
gold-match o_all
gold-match u_unit.quotient_r
gold-match u_unit.remainder_r
gold-match u_unit.divisor_r

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
