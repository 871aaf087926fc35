# Post-synthesis timing

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Leave out recovery and removal, because the reset tree is not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Report worst setup per clock and corner
foreach corner {WC BC} {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 1 \
      -to [get_clocks $name]]
    if {[llength $paths] == 0} {
      puts "jbf_setup $corner $name none"
      continue
    }
    set path [lindex $paths 0]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts "jbf_setup $corner $name [get_property $path slack] $start $end"
  }
}

# Print the worst paths at the slow corner
report_checks -path_delay max -corner WC -group_path_count 5 -format end
report_checks -path_delay max -corner WC -group_path_count 1 -fields {fanout cap slew}
report_worst_slack -max
report_tns -max
