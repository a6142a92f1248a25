# Synthesis of the default build at the slow corner, with the timing summary.
# Arguments: output folder, then the Liberty files.
set out [lindex $argv 0]
foreach lib [lrange $argv 1 end] {
  read_liberty $lib
}
set sources {}
set list [open rtl/rbl_psm.f]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line]} {
    lappend sources rtl/$line
  }
}
close $list
read_rtl -top rbl_psm -ignore_assertions {*}$sources
link_design rbl_psm
read_sdc syn/rbl_psm.sdc
# Aim synthesis at 90% of the period. The last 10% stays out of area recovery,
# so routing keeps that margin; the clock in the constraints is unchanged.
set_layout_estimate -figures {aim 0.9}
synthesize
report_results
puts "worst setup slack main_clk: [worst_slack -max]"
report_checks -group_count 5 > $out/timing.rpt
report_cell_usage > $out/cells.rpt
write_netlist $out/rbl_psm.v
