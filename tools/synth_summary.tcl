# Summary of a synthesis run from its reports, shared by both blocks' scripts.
# A report line that is not found, or a negative slack at the stated clock,
# stops the run with an error, so the make target fails.

proc report_text {path} {
  set file [open $path]
  set text [read $file]
  close $file
  return $text
}

proc report_value {path pattern} {
  if {![regexp -line -- $pattern [report_text $path] -> value]} {
    error "$path: no line matches '$pattern'"
  }
  return $value
}

# The estimate gives each path's slack against the aim, so the share that the
# aim keeps back is added to the least of them
proc estimate_slack {path module} {
  set reserve [report_value $path \
    "^Module $module: period \[0-9.\]+, of which the aim leaves (\[0-9.\]+) unused"]
  set path_slacks [regexp -all -inline -line -- {^Path from .*, slack ([-0-9.]+)$} \
    [report_text $path]]
  if {[llength $path_slacks] == 0} {
    error "$path: no path"
  }
  set least {}
  foreach {line slack} $path_slacks {
    if {$least eq "" || $slack < $least} {
      set least $slack
    }
  }
  return [expr {$least + $reserve}]
}

proc results_summary {out} {
  return [dict create \
    cells [report_value $out/results.rpt {^cells (\d+)$}] \
    registers [report_value $out/results.rpt {^registers (\d+)$}] \
    area [report_value $out/results.rpt {^area ([-0-9.]+)$}] \
    ideal_slack [report_value $out/results.rpt {^worst slack ([-0-9.]+)$}] \
    ideal_tns [report_value $out/results.rpt {^total negative slack ([-0-9.]+)$}]]
}

# The layout estimate is the timing at the stated clock; the ideal-clock slack
# before repair may be negative, because repair and layout buffer large fan-outs
proc require_timing {estimate} {
  if {$estimate < 0} {
    error [format "timing not met: %.1f ps worst slack by the layout estimate" $estimate]
  }
}
