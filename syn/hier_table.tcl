# Mapped cells per unit from a synthesis run that kept the hierarchy

set stat_file $::env(REPORTS_DIR)/synth_stat.txt
set top $::env(DESIGN_NAME)
if {![file exists $stat_file]} {
  error "missing $stat_file"
}
set fh [open $stat_file r]
set stat_lines [split [read $fh] "\n"]
close $fh

# Module sections: local cells, flops, macros and the submodules below
set module ""
set part ""
set local_cells [dict create]
set local_flops [dict create]
set local_macros [dict create]
set children [dict create]
foreach line $stat_lines {
  if {[regexp {^=== (.*) ===$} $line -> name]} {
    set module [string trimleft $name "\\"]
    set part ""
    if {$module eq "design hierarchy"} {
      break
    }
    dict set local_cells $module 0
    dict set local_flops $module 0
    dict set local_macros $module 0
    dict set children $module {}
    continue
  }
  if {$module eq ""} {
    continue
  }
  if {[string trim $line] eq ""} {
    set part ""
  } elseif {[regexp {^\s*([0-9]+)\s+(?:[0-9.eE+-]+\s+)?cells$} $line -> count]} {
    dict set local_cells $module $count
    set part cells
  } elseif {[regexp {^\s*([0-9]+)\s+(?:[0-9.eE+-]+\s+)?submodules$} $line]} {
    set part submodules
  } elseif {$part ne "" && [regexp {^\s*([0-9]+)\s+(?:[0-9.eE+-]+\s+)?(\S+)$} $line -> count type]} {
    set type [string trimleft $type "\\"]
    if {$part eq "submodules"} {
      dict lappend children $module $type $count
    } elseif {[string match fake* $type]} {
      dict incr local_macros $module $count
    } elseif {[string match *DFF* $type]} {
      dict incr local_flops $module $count
    }
  } elseif {$part ne ""} {
    error "cannot parse line of module $module in $stat_file: $line"
  }
}
if {![dict exists $local_cells $top]} {
  error "no section for $top in $stat_file"
}
if {[dict size $local_cells] < 2} {
  error "$stat_file has no submodules, so the hierarchy was not kept"
}

# Instances of every module, walking down from the top
set instances [dict create $top 1]
set order [list $top]
for {set i 0} {$i < [llength $order]} {incr i} {
  set parent [lindex $order $i]
  foreach {child count} [dict get $children $parent] {
    if {![dict exists $local_cells $child]} {
      error "submodule $child of $parent has no section in $stat_file"
    }
    if {![dict exists $instances $child]} {
      dict set instances $child 0
      lappend order $child
    }
    dict incr instances $child [expr {$count * [dict get $instances $parent]}]
  }
}

# Variants of one unit are added up under the unit name
proc unit_name {module} {
  regsub {^\$paramod\$[^\\]*\\} $module "" module
  regsub {[$\\].*$} $module "" module
  return $module
}
set rows [dict create]
foreach module $order {
  set unit [unit_name $module]
  set n [dict get $instances $module]
  if {![dict exists $rows $unit]} {
    dict set rows $unit [list 0 0 0 0]
  }
  lassign [dict get $rows $unit] count cells flops macros
  dict set rows $unit [list [expr {$count + $n}] \
    [expr {$cells + $n * [dict get $local_cells $module]}] \
    [expr {$flops + $n * [dict get $local_flops $module]}] \
    [expr {$macros + $n * [dict get $local_macros $module]}]]
}

puts ""
puts "Cells per unit, build $::env(FLOW_VARIANT), excluding the cells of submodules"
puts [format "%-24s %9s %10s %9s %7s" Unit Instances Cells Flops Macros]
set total 0
foreach unit [lsort [dict keys $rows]] {
  lassign [dict get $rows $unit] count cells flops macros
  puts [format "%-24s %9d %10d %9d %7d" $unit $count $cells $flops $macros]
  incr total $cells
}
puts [format "%-24s %9s %10d" Total "" $total]
