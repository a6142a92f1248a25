# Every map fits the frame, and its records follow in start order, each ending
# at or before the next one's start. Layout and the directed step with
# NUM_ALLOC 4, NUM_ONU 2 and MAP_RECORDS 4, under the output contract of the
# passes, proved by induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS rbl_dba_pkg.sv rbl_dba_onu.sv rbl_dba_directed.sv rbl_dba_layout.sv rbl_dba_formal_layout.sv --top rbl_dba_formal_layout
prep -top rbl_dba_formal_layout
check -assert

[files]
../rtl/rbl_dba_pkg.sv
../rtl/rbl_dba_onu.sv
../rtl/rbl_dba_directed.sv
../rtl/rbl_dba_layout.sv
rbl_dba_formal_layout.sv
