+incdir+.
rbl_dba_tests_if.sv
rbl_dba_tests_pkg.sv
rbl_dba_apb_master.sv
rbl_dba_framer_model.sv
rbl_dba_upstream_model.sv
rbl_dba_tb.sv
