# The report FIFO loses, duplicates and reorders nothing, proved by induction
# with MAP_RECORDS 4 (a FIFO of 72 reports in flops) and every input free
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
read_slang -DSYNTHESIS rbl_dba_pkg.sv rbl_dba_macro_pkg.sv rbl_dba_ram_row_select.sv rbl_dba_ram_1r1w.sv rbl_dba_report.sv rbl_dba_formal_report.sv --top rbl_dba_formal_report
prep -top rbl_dba_formal_report
check -assert

[files]
../rtl/rbl_dba_pkg.sv
../rtl/rbl_dba_macro_pkg.sv
../rtl/rbl_dba_ram_row_select.sv
../rtl/rbl_dba_ram_1r1w.sv
../rtl/rbl_dba_report.sv
rbl_dba_formal_report.sv
