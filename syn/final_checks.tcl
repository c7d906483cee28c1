# TIMING BY CORNER
set report [open $::env(REPORTS_DIR)/6_checks.rpt w]
foreach corner $::timing_corners {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      set worst none
    }
    puts $report "$check $corner $worst"
  }
}

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted. Pins that abut need no wire, so the
# router's own answer is reported next to the count.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
puts $report "design_is_routed [design_is_routed]"
close $report

# SLEW AND CAPACITANCE LIMITS
# Pins and ports over their maximum transition or capacitance, one report for each corner. A clean
# corner reports nothing, so each file starts with its corner's name.
foreach corner $::timing_corners {
  set file $::env(REPORTS_DIR)/6_limits_$corner.rpt
  set handle [open $file w]
  puts $handle "limits $corner"
  close $handle
  report_check_types -scenes $corner -max_slew -max_capacitance -violators -digits 1 >> $file
}

# DRC OF THE FINAL LAYOUT
drt::check_drc -output_file $::env(REPORTS_DIR)/6_final_drc.rpt
