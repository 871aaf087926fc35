# Timing repair of a block with child macros after clock tree synthesis

# Allow more buffers than the flow's default of 20% of the instances. The
# clock reaches the registers of a block spread around its macros some 300 ps
# after the clock port, so each register fed from an input port needs about
# that much hold delay, and such a block has few cells of its own.
repair_timing_helper -max_buffer_percent 60

# Let the new buffers move up to 100 um across and 50 um up or down, because
# they crowd around the registers beside the input pins and the flow's limit
# left 163 of them without a site on jbf_apod
set result [catch { detailed_placement -max_displacement {100 50} } message]
if { $result != 0 } {
  error "Detailed placement failed after the block's timing repair: $message"
}
check_placement -verbose
