# ============================================================================
# signoff_report.tcl
# Routed nets and slack per corner after extraction
# ============================================================================

set report_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set handle      [open $report_file w]

# ============================================================================
# Routing
# ============================================================================

# A signal net with two or more pins and no wire is counted as not routed
set block        [ord::get_db_block]
set signal_nets  0
set routed_nets  0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $handle "nets $routed_nets routed of $signal_nets"

# ============================================================================
# Slack per corner
# ============================================================================

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      set worst none
    }
    puts $handle "slack $check $corner $worst"
  }
}

close $handle
