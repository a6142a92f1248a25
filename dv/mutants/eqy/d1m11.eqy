# Mutant d1m11: the failure type follows the head request in every cycle
# without a failure and holds through a failure, instead of being taken only at
# a failure. A failure needs the head in its waiting state, and no path into
# that state changes the head's type, so the type taken one cycle before the
# failure is the one the unchanged unit takes at the failure. Both designs show
# the same type whenever the failure strobe is high. In the top only the engine
# reads the failure type, and only with the strobe. The harness wires the
# negotiation unit and the engine to each other as the top does, with their
# other inputs free, so the engine's logic is in the proof. It registers every
# output of both units except the failure type.
#
# Every net is matched by name except the head's state and type with their
# next values, the interval expiry, the failure flag with its next value and
# the failure type, together with the port and harness names of the same nets.
# The invariant relates their values across cycles, so the partitions that
# read them, among them the engine's failure decode, carry these registers of
# both designs. The units' configuration ports carry the harness input
# unchanged and are left out of the matching too, since each of their bits
# would otherwise become a partition of its own.

[gold]
read_slang -D SYNTHESIS gold/rbl_psm_pkg.sv gold/rbl_psm_engine.sv gold/rbl_psm_negotiation.sv dv/mutants/eqy/rbl_psm_negotiation_engine_from_reset.sv
prep -flatten -top rbl_psm_negotiation_engine_from_reset
# The engine's target decode is read as a ROM, which the provers do not take
memory_map

[gate]
read_slang -D SYNTHESIS rtl/rbl_psm_pkg.sv rtl/rbl_psm_engine.sv rtl/rbl_psm_negotiation.sv dv/mutants/eqy/rbl_psm_negotiation_engine_from_reset.sv
prep -flatten -top rbl_psm_negotiation_engine_from_reset
memory_map

[match *]
# Head of the queue
gold-nomatch u_negotiation.head_r
gold-nomatch u_negotiation.head_nxt
gold-nomatch u_negotiation.head_type_r
gold-nomatch u_negotiation.head_type_nxt
gold-nomatch u_negotiation.o_req_type
gold-nomatch req_type

# Failure strobe
gold-nomatch u_negotiation.interval_done
gold-nomatch u_negotiation.fail_nxt
gold-nomatch u_negotiation.fail_r
gold-nomatch u_negotiation.o_req_fail
gold-nomatch u_negotiation.o_ev_fail
gold-nomatch u_engine.i_req_fail
gold-nomatch req_fail
gold-nomatch ev_fail

# Failure type
gold-nomatch u_negotiation.fail_type_r
gold-nomatch u_negotiation.o_fail_type
gold-nomatch u_engine.i_fail_type
gold-nomatch fail_type

# Configuration ports
gold-nomatch u_engine.i_cfg
gold-nomatch u_negotiation.i_cfg

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
