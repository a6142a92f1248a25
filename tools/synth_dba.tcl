# Synthesis of a Rubellite-DBA build at the ASAP7 slow corner.
# Arguments: output folder, build file list, threads, then the standard cell
# Liberty files, then "--macros" and the memory macros' Liberty files.
set out [lindex $argv 0]
set build_list [lindex $argv 1]
set threads [lindex $argv 2]
set libs [lrange $argv 3 end]
set split [lsearch -exact $libs --macros]
if {$split < 0} {
  error "no --macros in the arguments"
}
set cell_libs [lrange $libs 0 [expr {$split - 1}]]
set macro_libs [lrange $libs [expr {$split + 1}] end]

# The first library sets the time unit, so the macros come last
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty $lib
}

# Sources and parameters from the build's list. The list of macro models is
# passed over, so the macro cells come from their Liberty files.
set sources {}
set parameters {}
proc read_list {path} {
  global sources parameters
  set folder [file dirname $path]
  set list [open $path]
  foreach line [split [read $list] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line]} {
      continue
    }
    if {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      if {![string match "macros/*" $nested]} {
        read_list [file join $folder $nested]
      }
    } elseif {[regexp {^-G(\w+)=(\S+)$} $line -> name value]} {
      lappend parameters -parameter $name=$value
    } else {
      lappend sources [file join $folder $line]
    }
  }
  close $list
}
read_list $build_list

set_thread_count $threads
read_rtl -top rbl_dba -ignore_assertions {*}$parameters {*}$sources
link_design rbl_dba
read_sdc syn/rbl_dba.sdc

# Aim synthesis at 90% of the period. The last 10% stays out of area recovery,
# so routing keeps that margin; the clock in the constraints is unchanged.
set_layout_estimate -figures {aim 0.9}
synthesize

report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
report_cell_usage -flat > $out/cells_flat.rpt
report_checks -group_count 20 > $out/timing.rpt
write_netlist $out/rbl_dba.v

source [file join [file dirname [info script]] synth_summary.tcl]
set results [results_summary $out]
set estimate_slack [estimate_slack $out/estimate.rpt rbl_dba]
set cells [dict get $results cells]
set registers [dict get $results registers]
set area [dict get $results area]
set ideal_slack [dict get $results ideal_slack]
set ideal_tns [dict get $results ideal_tns]

set macros {}
set macro_area 0.0
foreach {line count cell_area cell} [regexp -all -inline -line -- \
    {^\s*(\d+)\s+([0-9.]+)\s+(fake(?:ram7|regfile)_\w+)\s*$} [report_text $out/cells_flat.rpt]] {
  lappend macros "$count $cell"
  set macro_area [expr {$macro_area + $cell_area}]
}
if {[llength $macros] == 0} {
  error "$out/cells_flat.rpt: no memory macro"
}

puts "== rbl_dba synthesis summary"
puts "cells                $cells"
puts "registers            $registers"
puts [format "area                 %.1f um2 (macros %.1f, standard cells %.1f)" $area $macro_area \
  [expr {$area - $macro_area}]]
puts "memory macros        [join $macros {, }]"
puts [format "worst slack          %.1f ps by the layout estimate" $estimate_slack]
puts [format "                     %.1f ps worst, %.1f ps total, ideal clocks before repair" \
  $ideal_slack $ideal_tns]
require_timing $estimate_slack
