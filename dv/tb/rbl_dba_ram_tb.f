// Unit bench of the RAM wrappers
rbl_dba_ram_check.sv
rbl_dba_ram_tb.sv
