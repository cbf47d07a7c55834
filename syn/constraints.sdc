# Clocks. The two clocks come from one reference with an exact 13:1 ratio but an
# unknown phase, so every crossing goes through a synchronizer. The crossings are
# constrained at the end of this file.
set core_period 1879.8
set sample_period [expr {13 * $core_period}]
set design $::env(DESIGN_NAME)

if {$design eq "ml_baseband"} {
  set core_clock_port clk_core
} else {
  set core_clock_port clk
}
create_clock -name clk_core -period $core_period [get_ports $core_clock_port]
if {[llength [get_ports -quiet clk_sample]]} {
  create_clock -name clk_sample -period $sample_period [get_ports clk_sample]
}
set clock_ports [get_ports -quiet {clk_core clk clk_sample}]

# BLOCK PINS
set rf_ports [get_ports -quiet {rf_l1_i* rf_l1_q* rf_l2_i* rf_l2_q* rf_l5_i* rf_l5_q*}]
if {[llength $rf_ports]} {
  set_input_delay -clock clk_sample -max [expr {0.4 * $sample_period}] $rf_ports
  set_input_delay -clock clk_sample -min [expr {0.05 * $sample_period}] $rf_ports
}

# Asynchronous inputs. The resets are asserted asynchronously and released through
# synchronizers, and event_in is an asynchronous input.
set async_ports [get_ports -quiet {rst_core_n rst_sample_n event_in}]
if {[llength $async_ports]} {
  set_false_path -from $async_ports
}

# CORE PORTS
set special_names {}
foreach port [concat $clock_ports $rf_ports $async_ports] {
  lappend special_names [get_full_name $port]
}
set core_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $special_names [get_full_name $port]] < 0} {
    lappend core_inputs $port
  }
}

# Port budgets of a unit. The period is split between the two units at every port
# from the logic on each side (syn/unit_ports.tcl): a side with no more than an
# enable or select between the port and its register or macro gets a quarter, a side
# with logic gets three quarters, and two sides with logic get half each.
proc driver_share {driver_logic receiver_logic} {
  if {!$driver_logic} {
    return 0.25
  }
  if {$receiver_logic} {
    return 0.5
  }
  return 0.75
}

# A neighbour's registers hang on the same balanced clock tree as the unit's own, so
# the port delays of a unit are taken from the clock at one of its registers. With
# propagated clocks this credits the tree's insertion delay at each corner.
set reference_pin {}
if {$design ne "ml_baseband"} {
  set clock_pins {}
  foreach pin [all_registers -clock clk_core -clock_pins] {
    lappend clock_pins [list [get_full_name $pin] $pin]
  }
  set reference_pin [list -reference_pin [lindex [lsort -index 0 $clock_pins] 0 1]]
}

set block_ports {}
set own_logic {}
set neighbour_logic {}
if {$design ne "ml_baseband"} {
  source [file join $::env(SYN_DIR) unit_ports.tcl]
  set own_logic $unit_ports($design,own_logic)
  set neighbour_logic $unit_ports($design,neighbour_logic)
  set block_ports $unit_ports($design,block)
}

# Pins of the block keep 30 % of the period outside. Every port, of a unit or of the
# block, is held for 1 % of the period after the edge: the driving side must not change
# its output before then, and the receiving side is credited exactly that much. The
# smallest clock-to-output of a fast-corner flop (about 32 ps) less the clock skew
# covers it, so a registered output meets it with no hold buffer.
set port_hold [expr {0.01 * $core_period}]
foreach port $core_inputs {
  set bus [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  if {$design eq "ml_baseband" || $bus in $block_ports} {
    set_input_delay -clock clk_core -max [expr {0.3 * $core_period}] $port
    set_input_delay -clock clk_core -min $port_hold $port
  } else {
    set share [driver_share [expr {$bus in $neighbour_logic}] [expr {$bus in $own_logic}]]
    set_input_delay -clock clk_core {*}$reference_pin -max [expr {$share * $core_period}] \
      $port
    set_input_delay -clock clk_core {*}$reference_pin -min $port_hold $port
  }
}
foreach port [all_outputs] {
  set bus [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  if {$design eq "ml_baseband" || $bus in $block_ports} {
    set_output_delay -clock clk_core -max [expr {0.3 * $core_period}] $port
    set_output_delay -clock clk_core -min [expr {-$port_hold}] $port
  } else {
    set share [driver_share [expr {$bus in $own_logic}] [expr {$bus in $neighbour_logic}]]
    set_output_delay -clock clk_core {*}$reference_pin \
      -max [expr {(1.0 - $share) * $core_period}] $port
    set_output_delay -clock clk_core {*}$reference_pin -min [expr {-$port_hold}] $port
  }
}

# CLOCK CROSSING
# Three crossings of the input FIFO are timed, on the data path alone, and every other
# path between the clocks is cut. The paths are found once every port delay is set, so
# that a crossing through a port is cut as well.
# - The Gray write pointer gets one core period, the crossing delay that the read
#   latency of a write allows for.
# - An entry is read no earlier than three core edges after the first edge that can
#   catch its pointer, so two periods leave one for the capture window.
# - The flush source gets half a period. A sample-domain reset then reaches the flush
#   synchronizer at most one core edge after the pointer synchronizer, which is the
#   margin the flush needs to block every decision on a pointer caught mid-reset.
if {[llength [get_clocks -quiet clk_sample]]} {
  set pointer_ends {}
  set flush_ends {}
  set data_ends {}
  set other_ends {}
  foreach path_end [find_timing_paths -from [get_clocks clk_sample] -to [get_clocks clk_core] \
                      -path_delay max -endpoint_path_count 1 -group_path_count 1000000 \
                      -unique_paths_to_endpoint] {
    set pin [$path_end pin]
    set cell_name [get_full_name [get_cells -of_objects $pin]]
    if {[regexp {u_write_ptr_sync[./]sync_stage\[} $cell_name]} {
      lappend pointer_ends $pin
    } elseif {[regexp {u_flush_sync[./]sync_stage\[} $cell_name]} {
      lappend flush_ends $pin
    } elseif {[regexp {(^|[./])fe_input_data\[} $cell_name]} {
      lappend data_ends $pin
    } else {
      lappend other_ends $pin
    }
  }
  if {![llength $pointer_ends] || [llength $flush_ends] != 1 || ![llength $data_ends]} {
    error "constraints.sdc: input FIFO crossing not found ([llength $pointer_ends]\
      pointer, [llength $flush_ends] flush and [llength $data_ends] entry endpoints)"
  }

  set_false_path -from [get_clocks clk_core] -to [get_clocks clk_sample]
  set_false_path -hold -from [get_clocks clk_sample] -to [get_clocks clk_core]
  if {[llength $other_ends]} {
    set_false_path -setup -from [get_clocks clk_sample] -to $other_ends
  }
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks clk_sample] \
    -to $pointer_ends
  set_max_delay -ignore_clock_latency [expr {2 * $core_period}] \
    -from [get_clocks clk_sample] -to $data_ends
  set_max_delay -ignore_clock_latency [expr {0.5 * $core_period}] \
    -from [get_clocks clk_sample] -to $flush_ends
}
