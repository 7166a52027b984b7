# Corner timing and routing of a finished layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set path $::env(REPORTS_DIR)/abx_pnr.rpt
set report [open $path.part w]

# Worst and total negative slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set worst [sta::worst_slack -corner $corner $flag]
    set total [sta::total_negative_slack -corner $corner $flag]
    puts $report [format "timing %s %s wns %.1f tns %.1f" $corner $check $worst $total]
  }
}

# Count signal nets with two or more pins and no routed wire
set unrouted 0
set signal 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} { continue }
  incr signal
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $report "nets signal $signal unrouted $unrouted"

# Count the ports that lack an input or output delay
check_setup -no_input_delay -no_output_delay > $::env(REPORTS_DIR)/abx_check_setup.rpt
puts $report "check_setup written"
close $report
file rename -force $path.part $path
puts "pnr: $path written"
