// Unit bench of the register block
rbl_dba_regs_tb.sv
