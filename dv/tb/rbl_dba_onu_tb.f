// Unit bench of the ONU state
rbl_dba_onu_tb.sv
