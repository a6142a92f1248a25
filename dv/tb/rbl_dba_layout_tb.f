// Unit bench of layout and the directed step
rbl_dba_layout_tb.sv
