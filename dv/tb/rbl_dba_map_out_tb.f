// Unit bench of the map output
rbl_dba_map_out_tb.sv
