# Synthesis of the default build at the ASAP7 slow corner, with its summary.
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

report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
report_checks -group_count 20 > $out/timing.rpt
write_netlist $out/rbl_psm.v

source [file join [file dirname [info script]] synth_summary.tcl]
set results [results_summary $out]
set estimate [estimate_slack $out/estimate.rpt rbl_psm]

puts "== rbl_psm synthesis summary"
puts "cells                [dict get $results cells]"
puts "registers            [dict get $results registers]"
puts [format "area                 %.1f um2" [dict get $results area]]
puts [format "worst slack          %.1f ps by the layout estimate" $estimate]
puts [format "                     %.1f ps worst, %.1f ps total, ideal clocks before repair" \
  [dict get $results ideal_slack] [dict get $results ideal_tns]]
require_timing $estimate
