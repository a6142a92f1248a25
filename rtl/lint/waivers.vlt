`verilator_config
// The package carries the full register map and field set for every build and
// for the C header, so a given build leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*rbl_psm_pkg.sv"
