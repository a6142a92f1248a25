// Rubellite-DBA sources, packages and wrappers first. The macro models are for
// simulation and lint; synthesis takes those cells from their Liberty files.
rbl_dba_pkg.sv
rbl_dba_macro_pkg.sv
-F macros/rbl_dba_macros.f
rbl_dba_macro_1p.sv
rbl_dba_macro_1r1w.sv
rbl_dba_ram_row_select.sv
rbl_dba_ram_1p.sv
rbl_dba_ram_1r1w.sv
rbl_dba_frame.sv
rbl_dba_tables.sv
rbl_dba_onu.sv
rbl_dba_report.sv
rbl_dba_divider.sv
rbl_dba_pass_prep.sv
rbl_dba_pass_sums.sv
rbl_dba_pass_update.sv
rbl_dba_pass_chain.sv
rbl_dba_pass.sv
rbl_dba_directed.sv
rbl_dba_layout.sv
rbl_dba_map_out.sv
rbl_dba_regs.sv
rbl_dba.sv
