# Juterbog-BF timing constraints (times in ps)

set clk_period 1667
set frame_period 26667

# Port delays as fractions of the period of the port's clock
set input_max 0.30
set input_min 0.05
set output_max 0.30
set output_min 0.00

# Bits of a bus port, or none when this design has no such port. Look the name
# up plainly first, because a bus pattern for a missing port is an error.
proc bus_bits {name} {
  if {[llength [get_ports -quiet $name*]] == 0} {
    return {}
  }
  return [get_ports "$name\[*\]"]
}

# Inputs that reach a cell or another port. A unit netlist keeps the whole
# configuration bus as ports, and most of them are left unconnected. Only the
# connected inputs take a port delay, because OpenSTA seeds a tag of its own
# for every input delay, and the 9,600 of jbf_seq made each timing update take
# about 100 s. An unconnected input has no path, so no check is lost.
proc connected {ports} {
  set block [ord::get_db_block]
  set result {}
  foreach port $ports {
    set net [[$block findBTerm [get_full_name $port]] getNet]
    if {$net ne "NULL" && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
      lappend result $port
    }
  }
  return $result
}

# Core clock
create_clock -name clk -period $clk_period [get_ports clk]

# Frame clocks, one per lane present on this design
set lanes [llength [bus_bits afe_frame_clk]]
for {set lane 0} {$lane < $lanes} {incr lane} {
  create_clock -name frame_clk_$lane -period $frame_period [get_ports "afe_frame_clk\[$lane\]"]
}

# Sort the front-end ports into their lanes
set frame_ports {}
for {set lane 0} {$lane < $lanes} {incr lane} {
  set lane_ports($lane) {}
}
foreach bus {afe_frame_valid afe_frame_data afe_frame_index afe_rst_n} {
  set bits [bus_bits $bus]
  if {[llength $bits] == 0} {
    continue
  }
  set lane_bits [expr {[llength $bits] / $lanes}]
  foreach bit $bits {
    set name [get_full_name $bit]
    regexp {\[([0-9]+)\]$} $name -> index
    lappend lane_ports([expr {$index / $lane_bits}]) $bit
    lappend frame_ports $name
  }
}

# Front-end inputs, launched by their own frame clock
for {set lane 0} {$lane < $lanes} {incr lane} {
  set_input_delay -max [expr {$input_max * $frame_period}] -clock frame_clk_$lane $lane_ports($lane)
  set_input_delay -min [expr {$input_min * $frame_period}] -clock frame_clk_$lane $lane_ports($lane)
}

# Every other input and every output is on clk
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $frame_ports [get_full_name $port]] < 0} {
    lappend core_inputs $port
  }
}
set core_inputs [connected $core_inputs]
set_input_delay -max [expr {$input_max * $clk_period}] -clock clk $core_inputs
set_input_delay -min [expr {$input_min * $clk_period}] -clock clk $core_inputs
set_output_delay -max [expr {$output_max * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {$output_min * $clk_period}] -clock clk [all_outputs]

# Bound each crossing between clk and a frame clock to one core period and drop
# its hold check. The phase between the domains is unknown, and only the gray
# FIFO pointers and the reset handshake cross, whose bits must not skew apart.
for {set lane 0} {$lane < $lanes} {incr lane} {
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks frame_clk_$lane] -to [get_clocks clk]
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks frame_clk_$lane]
  set_false_path -hold -from [get_clocks frame_clk_$lane] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks frame_clk_$lane]
}

# Drop the checks of each reset into the other domain at the asynchronous
# reset pins where it meets the other clock: the core side's stretcher of the
# front-end reset and the write side's reset synchronizer. Both are sampled
# two edges before they act. Any other path from either reset stays timed.
# Without this the crossing bound above also took the 8 ns input delay of
# afe_rst_n and failed by 6.3 ns on the core side.
proc sync_reset_pins {pattern} {
  set pins {}
  foreach cell [get_cells -quiet -hierarchical $pattern] {
    foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
      if {[regexp {/(RESETN|SETN)$} [get_full_name $pin]]} {
        lappend pins $pin
      }
    }
  }
  return $pins
}

set front_resets [bus_bits afe_rst_n]
if {[llength $front_resets] > 0} {
  set read_sync_pins [sync_reset_pins *u_rd_far_rst_hold*]
  set write_sync_pins [sync_reset_pins *u_wr_rst_sync*]
  # Leave the crossings timed where the synchronizers are not in this netlist
  # (the top-level glue, with the units as black boxes)
  if {[llength $read_sync_pins] > 0} {
    set_false_path -from $front_resets -to $read_sync_pins
  }
  if {[llength $write_sync_pins] > 0} {
    set_false_path -from [get_ports rst_n] -to $write_sync_pins
  }
  puts "reset crossings: [llength $read_sync_pins] read-side and [llength $write_sync_pins] write-side synchronizer pins"
}
