# Sign-off figures of one routed unit, read by scripts/pnr_report.py. The final
# database is timed with the extracted parasitics and propagated clocks under the
# current syn/constraints.sdc, at the slow and the fast corner.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_sdc $::env(SDC_FILE)
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set summary [open $::env(REPORTS_DIR)/signoff.rpt w]
set paths $::env(REPORTS_DIR)/signoff_paths.rpt

# SIZE
set block [ord::get_db_block]
set physical [find_physical_only_masters]
set cells 0
foreach inst [$block getInsts] {
  if {[lsearch -exact $physical [[$inst getMaster] getName]] < 0} {
    incr cells
  }
}
puts $summary "signoff cells $cells"
puts $summary [format "signoff area %.1f" [expr {[rsz::design_area] * 1e12}]]

# ROUTING
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $summary "signoff routed_nets $routed"
puts $summary "signoff unrouted_nets $unrouted"

# TIMING
foreach corner $::env(CORNERS) {
  puts $summary [format "signoff setup_%s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $summary [format "signoff hold_%s %.1f" $corner [sta::worst_slack -min -corner $corner]]
}

# CLOCK CROSSING
# Only the bounded paths of the input FIFO are constrained between the two clocks
if {[llength [get_clocks -quiet clk_sample]]} {
  foreach corner $::env(CORNERS) {
    set crossing_slack {}
    foreach path_end [find_timing_paths -from [get_clocks clk_sample] -to [get_clocks clk_core] \
                        -path_delay max -corner $corner -group_path_count 1000 \
                        -endpoint_path_count 1] {
      set slack [sta::time_sta_ui [$path_end slack]]
      if {$crossing_slack eq {} || $slack < $crossing_slack} {
        set crossing_slack $slack
      }
    }
    if {$crossing_slack eq {}} {
      close $summary
      error "no timed path from clk_sample to clk_core at corner $corner"
    }
    puts $summary [format "signoff crossing_%s %.1f" $corner $crossing_slack]
  }
}
close $summary

# Worst paths of each corner for the record
file delete $paths
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 5 >> $paths
    report_checks -path_delay $delay -corner $corner -fields {fanout cap slew} >> $paths
  }
}
