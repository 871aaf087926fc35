# Post-synthesis timing

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(JBF_STA_DESIGN) $::env(JBF_STA_SDC)

# Time a layout with its extracted parasitics and propagated clocks
set sta_recovery_removal_checks_enabled 1
if {[info exists ::env(JBF_STA_SPEF)]} {
  read_spef $::env(JBF_STA_SPEF)
  set_propagated_clock [all_clocks]
}

# Budget each reset tree before placement. A net that drives more than 64
# asynchronous reset or set pins is not buffered yet, so its driver is given
# the delay of a buffered tree: at most 500 ps and at least 83 ps, the input
# delays of rst_n in the SDC, with a 60 ps transition at every pin. The same
# budget is what every layout takes for its rst_n port.
set reset_tree_min_pins 64
set reset_tree_max 500
set reset_tree_min 83
set reset_tree_slew 60

proc budget_reset_trees {} {
  set driver_of [dict create]
  set drivers [dict create]
  set count [dict create]
  foreach pin [concat [get_pins -hierarchical -quiet */RESETN] [get_pins -hierarchical -quiet */SETN]] {
    set net [$pin net]
    if {$net eq "NULL"} {
      continue
    }
    set key [get_full_name $net]
    if {![dict exists $driver_of $key]} {
      set driver {}
      set iter [$net connected_pin_iterator]
      while {[$iter has_next]} {
        set other [$iter next]
        if {[$other is_driver] && [$other is_leaf]} {
          set driver $other
        }
      }
      $iter finish
      dict set driver_of $key $driver
    }
    set driver [dict get $driver_of $key]
    if {$driver ne {}} {
      set name [get_full_name $driver]
      dict set drivers $name $driver
      dict incr count $name
    }
  }
  set trees 0
  set sinks 0
  dict for {name pins} $count {
    if {$pins <= $::reset_tree_min_pins} {
      continue
    }
    set driver [dict get $drivers $name]
    set inputs [get_pins -of_objects [get_cells -of_objects $driver] -filter "direction == input"]
    if {[llength $inputs] == 0} {
      continue
    }
    foreach scene [get_scenes] {
      set_assigned_delay -scene $scene -cell -max -from $inputs -to $driver $::reset_tree_max
      set_assigned_delay -scene $scene -cell -min -from $inputs -to $driver $::reset_tree_min
      set_assigned_transition -scene $scene -max $::reset_tree_slew $driver
      set_assigned_transition -scene $scene -min $::reset_tree_slew $driver
    }
    incr trees
    incr sinks $pins
  }
  puts "jbf_reset_trees $trees $sinks"
}

if {![info exists ::env(JBF_STA_SPEF)]} {
  budget_reset_trees
}

# Print one line per path for the summary
proc print_paths {tag corner delay clock paths} {
  foreach path $paths {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts "$tag $corner $clock [get_property $path slack] $start $end"
  }
}

# Report the worst setup path per clock at the slow corner, hold at the fast one
foreach {tag corner delay} {jbf_setup WC max jbf_hold BC min} {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
      -to [get_clocks $name]]
    if {[llength $paths] == 0} {
      puts "$tag $corner $name none"
      continue
    }
    print_paths $tag $corner $delay $name $paths
  }
}

# Report the worst recovery check at the slow corner, removal at the fast one.
# A block without asynchronous reset or set pins has no such check.
set async_pins [all_registers -async_pins]
foreach {tag corner delay} {jbf_recovery WC max jbf_removal BC min} {
  set paths {}
  if {[llength $async_pins] > 0} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -to $async_pins]
  }
  if {[llength $paths] == 0} {
    puts "$tag $corner none"
    continue
  }
  foreach path $paths {
    set clock [get_name [get_property $path endpoint_clock]]
    print_paths $tag $corner $delay $clock [list $path]
  }
}

# List every failing endpoint, so that the summary can sort them by unit
foreach {tag corner delay} {jbf_fail_setup WC max jbf_fail_hold BC min} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
    -group_path_count 100000 -endpoint_path_count 1]
  foreach path $paths {
    set clock [get_name [get_property $path endpoint_clock]]
    print_paths $tag $corner $delay $clock [list $path]
  }
  puts "jbf_count $tag [llength $paths]"
}

# Print the worst paths in full
report_checks -path_delay max -corner WC -group_path_count 5 -format end
report_checks -path_delay max -corner WC -group_path_count 3 -fields {fanout cap slew}
report_checks -path_delay min -corner BC -group_path_count 3 -fields {fanout cap slew}
report_worst_slack -max
report_worst_slack -min
report_tns -max

# Count the signal nets of a layout that have pins but no routing
if {[info exists ::env(JBF_STA_SPEF)]} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts "jbf_unrouted $unrouted"
}
