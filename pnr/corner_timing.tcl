# Setup and hold of the routed design at each corner, and its routing state,
# written to corner_timing.rpt in the flow's reports folder

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Extracted wires of the final step
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts stderr "corner_timing: no $spef"
  exit 1
}
read_spef $spef

set report [open $::env(REPORTS_DIR)/corner_timing.rpt w]

foreach corner $::env(CORNERS) {
  set setup_worst [worst_slack -max -corner $corner]
  set setup_total [total_negative_slack -max -corner $corner]
  set hold_worst [worst_slack -min -corner $corner]
  set hold_total [total_negative_slack -min -corner $corner]
  puts $report [format "corner %s setup_worst_ps %.1f setup_total_ps %.1f hold_worst_ps %.1f hold_total_ps %.1f" \
    $corner $setup_worst $setup_total $hold_worst $hold_total]
}

# Signal nets with more than one pin and no wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets_routed [expr {$signal_nets - $unrouted}] nets_unrouted $unrouted"
close $report
