// Unit bench of the report intake
rbl_dba_report_tb.sv
