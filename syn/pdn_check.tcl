# Power grid connectivity of a block with child macros

# Stop the flow on any instance that the grid does not reach. Run after
# detailed placement, because the macro placer leaves the standard cells
# stacked at the centres of their clusters, off the rails.
foreach net {VDD VSS} {
  check_power_grid -net $net
}
