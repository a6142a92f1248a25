// Rubellite-DBA sources, packages and wrappers first
rbl_dba_pkg.sv
rbl_dba_macro_pkg.sv
rbl_dba_macro_1p.sv
rbl_dba_macro_1r1w.sv
rbl_dba_ram_1p.sv
rbl_dba_ram_1r1w.sv
