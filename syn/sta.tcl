# Post-synthesis timing

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(JBF_STA_DESIGN) $::env(JBF_STA_SDC)

# Time a layout with its extracted parasitics and propagated clocks. Leave out
# recovery and removal before placement, because the reset tree is not buffered.
if {[info exists ::env(JBF_STA_SPEF)]} {
  read_spef $::env(JBF_STA_SPEF)
  set_propagated_clock [all_clocks]
} else {
  set sta_recovery_removal_checks_enabled 0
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
