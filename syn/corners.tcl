# worst slack of every path group at each corner, one line each
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    sta::redirect_string_begin
    report_checks -path_delay $path_delay -scenes $corner -format slack_only -digits 1
    foreach line [split [sta::redirect_string_end] "\n"] {
      if { [regexp {^(\S+)\s+(-?[0-9.]+)$} $line -> group slack] } {
        puts $report "$corner $check $group $slack"
      }
    }
  }
}
close $report
