# The map buffer being read is never written: build control and the map
# output with MAP_RECORDS 4, and layout's writes free within the contract that
# the layout harness proves, proved by induction
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS rbl_dba_pkg.sv rbl_dba_macro_pkg.sv rbl_dba_ram_row_select.sv rbl_dba_ram_1p.sv rbl_dba_frame.sv rbl_dba_map_out.sv rbl_dba_formal_buffer.sv --top rbl_dba_formal_buffer
prep -top rbl_dba_formal_buffer
memory_map
setundef -undriven -zero w:$memory*
opt_clean
check -assert

[files]
../rtl/rbl_dba_pkg.sv
../rtl/rbl_dba_macro_pkg.sv
../rtl/rbl_dba_ram_row_select.sv
../rtl/rbl_dba_ram_1p.sv
../rtl/rbl_dba_frame.sv
../rtl/rbl_dba_map_out.sv
rbl_dba_formal_buffer.sv
