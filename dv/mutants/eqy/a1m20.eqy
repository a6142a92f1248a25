# Mutant a1m20: the layout cursor resets to all ones. Only stages 5 and 6 read
# the cursor, and their valid flags reset low and rise only during a walk.
# Only a layout start begins a walk, and the start loads the cursor from the
# directed step, so both designs hold the same cursor before anything reads
# it. The walk flag, the valid flags and the cursor are left unmatched, so
# every partition that reads the cursor carries them from reset. Every other
# register of the unit is matched by name. The unit has the sizes of the
# minimum build, on which the row is tested.

[gold]
read_slang -D SYNTHESIS gold/rbl_dba_pkg.sv gold/rbl_dba_directed.sv gold/rbl_dba_layout.sv dv/mutants/eqy/rbl_dba_layout_from_reset.sv
prep -flatten -top rbl_dba_layout_from_reset

[gate]
read_slang -D SYNTHESIS rtl/rbl_dba_pkg.sv rtl/rbl_dba_directed.sv rtl/rbl_dba_layout.sv dv/mutants/eqy/rbl_dba_layout_from_reset.sv
prep -flatten -top rbl_dba_layout_from_reset

[match *]
nodefault
gold-nomatch started
gold-nomatch u_unit.walking_r
gold-nomatch u_unit.valid?_r
gold-nomatch u_unit.cursor_r
gold-match i_*
gold-match o_all
gold-match u_unit.*_r

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
