source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(LNH_STAGE)
set summary_file $::env(REPORTS_DIR)/lnh_sta_$stage.txt
set paths_file $::env(REPORTS_DIR)/lnh_paths_$stage.txt
file delete -force $summary_file $paths_file

# design and parasitics
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_2_yosys.sdc
  set checks {max}

  # The synchronized reset of a hub leaves its synchronizer on one net to every
  # unit, which is buffered only at placement. Its transition would spread into
  # every gate that it shares with data, so the synchronizer's arcs are
  # disabled, which leaves the reset ideal until placement.
  set reset_sync [get_cells -quiet u_hub.u_rst_sync.*]
  if {[llength $reset_sync] > 0} {
    set_disable_timing $reset_sync
  }
} elseif {$stage eq "place"} {
  # Placed but not clock-tree built, so the clock stays ideal, wires are
  # estimated from placement and hold waits for the clock tree.
  load_design 3_place.odb 3_place.sdc
  estimate_parasitics -placement
  set checks {max}
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set checks {max min}
}

set summary [open $summary_file w]
set failures {}

proc lnh_record {key value} {
  puts $::summary "$key $value"
  puts "lnh $key $value"
}

# size
set block [ord::get_db_block]
set macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
lnh_record "design -" $::env(DESIGN_NAME)
lnh_record "cells -" [llength [get_cells *]]
lnh_record "registers -" [llength [all_registers -edge_triggered]]
lnh_record "macros -" $macros
if {[info exists reset_sync] && [llength $reset_sync] > 0} {
  lnh_record "ideal-reset -" "u_hub.u_rst_sync.* ([llength $reset_sync] cells)"
}

# cells and registers per unit
# A unit kept as a module by lnh_units.tcl is the part of an instance name
# before its last hierarchy divider. Cells outside every kept unit count
# under the design itself.
proc lnh_unit {name} {
  set divider [string last / $name]
  if {$divider < 0} {
    return $::env(DESIGN_NAME)
  }
  return [string map {\\ {}} [string range $name 0 [expr {$divider - 1}]]]
}

set unit_cells [dict create]
set unit_registers [dict create]
foreach inst [$block getInsts] {
  dict incr unit_cells [lnh_unit [$inst getName]]
}
foreach register [all_registers -edge_triggered] {
  dict incr unit_registers [lnh_unit [get_full_name $register]]
}
set units [open $::env(REPORTS_DIR)/lnh_units_$stage.txt w]
puts $units [format "%-56s %9s %9s" unit cells registers]
foreach unit [lsort -dictionary [dict keys $unit_cells]] {
  set registers [expr {[dict exists $unit_registers $unit] ? [dict get $unit_registers $unit] : 0}]
  puts $units [format "%-56s %9d %9d" $unit [dict get $unit_cells $unit] $registers]
}
puts $units [format "%-56s %9d %9d" total [llength [$block getInsts]] \
  [llength [all_registers -edge_triggered]]]
close $units

# Logic depth counts the cells between the launching and the capturing
# register, buffers and inverters included.
proc lnh_depth {path_end} {
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} {
      continue
    }
    set cell [get_name [get_cells -of_objects $pin]]
    if {[lsearch -exact $cells $cell] < 0} {
      lappend cells $cell
    }
  }
  set depth [expr {[llength $cells] - 2}]
  if {[get_property [get_property $path_end startpoint] is_port]} {
    incr depth
  }
  if {[get_property [get_property $path_end endpoint] is_port]} {
    incr depth
  }
  return [expr {max($depth, 0)}]
}

proc lnh_record_path {name corner path_end} {
  lnh_record "$name $corner" [format %.1f [get_property $path_end slack]]
  lnh_record "$name-start $corner" [get_full_name [get_property $path_end startpoint]]
  lnh_record "$name-end $corner" [get_full_name [get_property $path_end endpoint]]
  lnh_record "$name-depth $corner" [lnh_depth $path_end]
}

# slack per corner
foreach corner $::env(CORNERS) {
  foreach check $checks {
    set name [expr {$check eq "max" ? "setup" : "hold"}]
    set path_ends [find_timing_paths -path_delay $check -scenes $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $path_ends] == 0} {
      lappend failures "no timed $name path at $corner"
      continue
    }
    set worst [lindex $path_ends 0]
    set slack [get_property $worst slack]
    lnh_record_path $name $corner $worst
    if {$slack < 0} {
      lappend failures "$name slack $slack ps at $corner"
    }

    # Port delays are estimates, so the worst path between two registers is
    # listed on its own as well.
    set internal [find_timing_paths -path_delay $check -scenes $corner \
      -from [all_registers -clock_pins] -to [all_registers -data_pins] \
      -group_path_count 1 -sort_by_slack]
    if {[llength $internal] > 0} {
      lnh_record_path "$name-internal" $corner [lindex $internal 0]
      report_checks -path_delay $check -scenes $corner -fields {fanout} -digits 1 \
        -from [all_registers -clock_pins] -to [all_registers -data_pins] >> $paths_file
    }

    report_checks -path_delay $check -scenes $corner -fields {fanout} \
      -digits 1 >> $paths_file
    report_checks -path_delay $check -scenes $corner -group_path_count 20 \
      -endpoint_path_count 1 -format end -digits 1 >> $paths_file
  }
}

# paths between units
# A path that runs through two kept units is timed whole only in a hub run, so
# the worst endpoints are searched for one. When none of them crosses units,
# the last endpoint's slack bounds every crossing path.
set crossing_count 2000
if {$stage ne "synth" && [string match lnh_hub_* $::env(DESIGN_NAME)]} {
  foreach corner $::env(CORNERS) {
    set path_ends [find_timing_paths -path_delay max -scenes $corner \
      -group_path_count $crossing_count -endpoint_path_count 1 -sort_by_slack]
    set crossing {}
    foreach path_end $path_ends {
      set path_units {}
      foreach point [get_property $path_end points] {
        set pin [get_property $point pin]
        if {[get_property $pin is_port]} {
          continue
        }
        set unit [lnh_unit [get_full_name [get_cells -of_objects $pin]]]
        if {[lsearch -exact $path_units $unit] < 0} {
          lappend path_units $unit
        }
      }
      if {[llength $path_units] > 1} {
        lappend crossing [list $path_end $path_units]
      }
    }
    lnh_record "crossing-searched $corner" [llength $path_ends]
    lnh_record "crossing-found $corner" [llength $crossing]
    if {[llength $path_ends] > 0} {
      lnh_record "crossing-bound $corner" [format %.1f [get_property [lindex $path_ends end] slack]]
    }
    if {[llength $crossing] > 0} {
      lassign [lindex $crossing 0] worst path_units
      lnh_record_path "setup-crossing" $corner $worst
      lnh_record "setup-crossing-units $corner" [join $path_units " "]
      report_checks -path_delay max -scenes $corner -fields {fanout} -digits 1 \
        -to [get_property $worst endpoint] >> $paths_file
    }
  }
}

# routing
if {$stage ne "synth" && $stage ne "place"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
      continue
    }
    set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$terms >= 2 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  lnh_record "unrouted -" $unrouted
  if {$unrouted > 0} {
    lappend failures "$unrouted unrouted nets"
  }

  set drc_errors ""
  set metrics_file $::env(LOG_DIR)/5_2_route.json
  if {[file exists $metrics_file]} {
    set handle [open $metrics_file]
    regexp {"detailedroute__route__drc_errors":\s*(\d+)} [read $handle] -> drc_errors
    close $handle
  }
  if {$drc_errors eq ""} {
    lappend failures "router DRC count missing from $metrics_file"
  } else {
    lnh_record "drc -" $drc_errors
    if {$drc_errors > 0} {
      lappend failures "$drc_errors router DRC violations"
    }
  }
}

# verdict
if {[llength $failures] == 0} {
  puts $summary "PASS"
} else {
  puts $summary "FAIL [join $failures {, }]"
}
close $summary
exit [expr {[llength $failures] > 0}]
