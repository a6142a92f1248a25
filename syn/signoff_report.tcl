# Sign-off figures of the routed design, one record a line, for pnr_report.py
set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $report_file w]
set worst_paths 10

proc clock_paths { corner clock delay args } {
  return [find_timing_paths -corner $corner -path_delay $delay -to [get_clocks $clock] \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
}

# Slack per corner, clock and check
foreach corner $::env(CORNERS) {
  foreach clock [lmap clock_object [all_clocks] { get_name $clock_object }] {
    foreach {check delay} {setup max hold min} {
      set paths [clock_paths $corner $clock $delay -group_path_count 1]
      if { [llength $paths] == 0 } {
        puts $out "slack $corner $clock $check none"
        continue
      }
      set worst [tcl::mathfunc::min {*}[lmap path $paths {get_property $path slack}]]
      set failing [clock_paths $corner $clock $delay -group_path_count 1000000 -slack_max 0]
      set tns 0.0
      foreach path $failing {
        set tns [expr { $tns + [get_property $path slack] }]
      }
      puts $out [format "slack %s %s %s worst %.2f tns %.2f failing %d" \
        $corner $clock $check $worst $tns [llength $failing]]

      # Endpoints within a tenth of the period, and the worst path between registers
      if { $check eq "setup" } {
        set margin [expr { 0.1 * [get_property [get_clocks $clock] period] }]
        set near [clock_paths $corner $clock max -group_path_count 1000000 -slack_max $margin]
        set internal [find_timing_paths -corner $corner -path_delay max -from [all_registers] \
          -to [get_clocks $clock] -group_path_count 1 -sort_by_slack]
        if { [llength $internal] == 0 } {
          set internal_worst none
        } else {
          set internal_worst [format "%.2f" [get_property [lindex $internal 0] slack]]
        }
        puts $out [format "margin %s %s near %d registers %s" $corner $clock [llength $near] \
          $internal_worst]
      }

      foreach path [clock_paths $corner $clock $delay -group_path_count $worst_paths] {
        puts $out [format "path %s %s %s %.2f %s %s" $corner $clock $check \
          [get_property $path slack] \
          [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]]]
      }
    }
  }
}

# Nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] ni {SIGNAL CLOCK RESET} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

# Logic cells and their area, leaving out taps and fill
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] ne "CORE" } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}
puts $out [format "cells %d area %.2f" $cells $area]

close $out
puts "wrote $report_file"
