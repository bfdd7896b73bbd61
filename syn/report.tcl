# Post-synthesis figures of one build or unit (openroad, through the flow's run target)

source $::env(SCRIPTS_DIR)/load.tcl
# The resized and placed stages are timed with placement parasitics. The
# resized one follows the resizer's buffering of high-fanout nets, the placed
# one detailed placement and its timing repair.
set stage [env_var_or_empty TKV_REPORT_STAGE]
set resized [expr {$stage in {resized placed}}]
if {$stage eq "placed"} {
  load_design 3_6_place_repair_timing.odb 3_place.sdc
  estimate_parasitics -placement
} elseif {$resized} {
  load_design 3_4_place_resized.odb 2_floorplan.sdc
  estimate_parasitics -placement
} else {
  load_design 1_2_yosys.v 1_synth.sdc
}

set worst_count 10
set stat_file $::env(REPORTS_DIR)/synth_stat.txt
set paths_file $::env(REPORTS_DIR)/synth_worst_paths.rpt
set scene WC

# Cell count, macros and area
if {![file exists $stat_file]} {
  error "missing $stat_file"
}
set fh [open $stat_file r]
set stat_lines [split [read $fh] "\n"]
close $fh

set cells ""
set area ""
set area_pattern [format {^\s*Chip area for (?:top )?module '\\%s':\s+([0-9.]+)\s*$} $::env(DESIGN_NAME)]
set macros 0
set macro_types {}
set flops 0
set in_cells 0
foreach line $stat_lines {
  if {[regexp {^\s*([0-9]+)\s+[0-9.eE+-]*\s*cells$} $line -> count]} {
    set cells $count
    set in_cells 1
  } elseif {[regexp $area_pattern $line -> value]} {
    set area $value
    set in_cells 0
  } elseif {$in_cells && [regexp {^\s*([0-9]+)\s+[0-9.eE+-]*\s*(\S+)$} $line -> count type]} {
    if {[string match fake* $type]} {
      incr macros $count
      lappend macro_types "$type $count"
    } elseif {[string match *DFF* $type]} {
      incr flops $count
    }
  } elseif {$in_cells && [string trim $line] ne ""} {
    error "cannot parse cell line in $stat_file: $line"
  }
}
if {$cells eq ""} {
  error "no cell count in $stat_file"
}
if {$area eq ""} {
  error "no chip area in $stat_file"
}

puts ""
puts "Build $::env(FLOW_VARIANT) ([env_var_or_empty VERILOG_TOP_PARAMS])"
puts [format "%-12s %s" Cells $cells]
if {$resized} {
  puts [format "%-12s %s" "Placed cells" [sta::network_leaf_instance_count]]
}
puts [format "%-12s %s (%s)" Macros $macros [join $macro_types ", "]]
puts [format "%-12s %s um^2" Area $area]
puts [format "%-12s %s" Flops $flops]

# Resets still have no buffer tree before placement, so we time data pins
# only there. After the resizer the reset has its tree and is timed as well.
if {!$resized} {
  set_false_path -from [get_ports i_rst_n]
}

# Cells between the ends of a path
proc path_depth {path_end} {
  set depth 0
  foreach pin [[$path_end path] pins] {
    if {![sta::Pin_is_top_level_port $pin] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  if {[$path_end is_check] || [$path_end is_output_delay]} {
    set start [get_property $path_end startpoint]
    if {![sta::Pin_is_top_level_port $start]} {
      incr depth -1
    }
  }
  return $depth
}

# Setup slack per path group at the slow corner
puts ""
puts [format "Setup at %s, clock period %.0f ps" $scene [get_property [get_clocks core_clock] period]]
puts [format "%-12s %10s %12s %10s %10s %6s" Group WNS TNS Failing Endpoints Depth]
set group_worst {}
foreach group {core_clock in2reg reg2out in2out} {
  set worst [find_timing_paths -path_delay max -path_group $group -scenes $scene \
               -group_path_count 1 -endpoint_path_count 1]
  if {[llength $worst] == 0} {
    if {$group eq "core_clock"} {
      error "no register paths in group core_clock"
    }
    puts [format "%-12s %10s" $group "no paths"]
    continue
  }
  # Path ends are freed by the next search, so we read them out at once
  set worst_end [lindex $worst 0]
  set wns [$worst_end slack]
  set depth [path_depth $worst_end]
  lappend group_worst $group [get_full_name [get_property $worst_end startpoint]] \
    [get_full_name [get_property $worst_end endpoint]]
  set failing [find_timing_paths -path_delay max -path_group $group -scenes $scene \
                 -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  set tns 0.0
  foreach path_end $failing {
    set tns [expr {$tns + [$path_end slack]}]
  }
  set ends [find_timing_paths -path_delay max -path_group $group -scenes $scene \
              -group_path_count 1000000 -endpoint_path_count 1]
  puts [format "%-12s %10.1f %12.1f %10d %10d %6d" $group [sta::time_sta_ui $wns] \
          [sta::time_sta_ui $tns] [llength $failing] [llength $ends] $depth]
}

puts ""
puts "Worst path of each group"
foreach {group start end} $group_worst {
  puts [format "%-12s %s -> %s" $group $start $end]
}

puts ""
puts "Worst $worst_count setup paths at $scene"
puts [format "%10s %6s  %-60s  %s" Slack Depth Startpoint Endpoint]
set worst [find_timing_paths -path_delay max -scenes $scene -sort_by_slack \
             -group_path_count [expr {$worst_count * 4}] -endpoint_path_count 1]
set seen {}
set listed 0
foreach path_end $worst {
  set end_name [get_full_name [get_property $path_end endpoint]]
  if {[dict exists $seen $end_name]} {
    continue
  }
  dict set seen $end_name 1
  puts [format "%10.1f %6d  %-60s  %s" [sta::time_sta_ui [$path_end slack]] [path_depth $path_end] \
          [get_full_name [get_property $path_end startpoint]] $end_name]
  incr listed
  if {$listed == $worst_count} {
    break
  }
}
report_checks -path_delay max -scenes $scene -sort_by_slack -group_path_count $worst_count \
  -endpoint_path_count 1 -fields {fanout} > $paths_file
puts "Full paths in $paths_file"
foreach {group start end} $group_worst {
  report_checks -path_delay max -path_group $group -scenes $scene -fields {fanout} >> $paths_file
}
