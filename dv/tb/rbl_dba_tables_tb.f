// Unit bench of the tables
rbl_dba_tables_tb.sv
