# Directed requests leave their queue in order, each placed or dropped once in
# one directed step, proved by induction with MAP_RECORDS 4 and every input free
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
read_slang -DSYNTHESIS rbl_dba_pkg.sv rbl_dba_directed.sv rbl_dba_formal_directed.sv --top rbl_dba_formal_directed
prep -top rbl_dba_formal_directed
check -assert

[files]
../rtl/rbl_dba_pkg.sv
../rtl/rbl_dba_directed.sv
rbl_dba_formal_directed.sv
