// Unit bench of the allocation passes
rbl_dba_pass_tb.sv
