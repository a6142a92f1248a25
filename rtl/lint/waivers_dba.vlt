`verilator_config
// The package carries the full register map, formats and limits for every
// build and for the C header, so any one unit or build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*rbl_dba_pkg.sv"
