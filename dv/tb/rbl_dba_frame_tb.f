// Unit bench of build control
rbl_dba_frame_tb.sv
