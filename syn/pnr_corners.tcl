# Figures of one unit after routing, written for syn/pnr_table.py (the flow's
# POST_FINAL_REPORT_TCL, run with the extracted parasitics already read)

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]

# Cells, macros and their area
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set fh [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $fh "cells $cells"
puts $fh "macros $macros"
puts $fh [format "area %.1f" $area]
puts $fh "unrouted $unrouted"

# Worst and total negative slack of every corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set wns [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    set tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
    puts $fh [format "%s_%s_wns %.1f" $check $corner $wns]
    puts $fh [format "%s_%s_tns %.1f" $check $corner $tns]
  }
}
close $fh
