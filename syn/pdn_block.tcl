# Power grid of a block with child macros

source $::env(SCRIPTS_DIR)/util.tcl

# Nets
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard cell grid, as the platform's block strategy
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {1.5}
add_pdn_connect -grid {top} -layers {M1 M2} -cut_pitch 0.54
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# Child macros obstruct M1 to M6 and bring their grid out on M6. The M7
# stripes run over the whole core, so that they reach the children and also
# join the pieces of the M5 and M6 grid that the macros cut apart. RAM macros
# take their grid from M5, as on the platform grid.
set child_names {}
set ram_names {}
foreach macro [find_macros] {
  set name [[$macro getMaster] getName]
  if { [string match fakeram* $name] } {
    dict set ram_names $name 1
  } else {
    dict set child_names $name 1
  }
}
set halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"
if { [dict size $child_names] > 0 } {
  define_pdn_grid -macro -cells [dict keys $child_names] -halo $halo -voltage_domains {CORE} -name {children}
  add_pdn_connect -grid {children} -layers {M6 M7}
}
if { [dict size $ram_names] > 0 } {
  define_pdn_grid -macro -cells [dict keys $ram_names] -halo {2.0 2.0 2.0 2.0} -voltage_domains {CORE} -name {rams}
  add_pdn_connect -grid {rams} -layers {M4 M5}
}
