# Static timing of the synthesized netlist at the slow corner
set out $::env(ABX_OUT)
source syn/asap7.tcl

# The platform's cells carry timing groups on output ports, harmless here
suppress_msg 1212
foreach lib [concat $std_libs $macro_libs] { read_liberty $lib }
read_verilog $out/abx_top.v
link_design abx_top
read_sdc syn/abx.sdc

# Whole design
report_checks -path_delay max -fields {fanout cap slew} -digits 1 > $out/worst_max.rpt
report_checks -path_delay min -digits 1 > $out/worst_min.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt
report_worst_slack -max -digits 1
report_tns -max -digits 1
report_worst_slack -min -digits 1

# Sort every register, macro and output by the unit it sits in
set endpoints [dict create]
foreach cell [concat [all_registers -cells] [get_cells -hierarchical -filter "ref_name =~ fake*"]] {
  set unit [lindex [split [get_full_name $cell] /] 0]
  if {[llength [split [get_full_name $cell] /]] == 1} { set unit top }
  dict lappend endpoints $unit $cell
}
dict set endpoints ports [all_outputs]

# Worst setup path per unit: slack, start, end and logic depth
set summary [open $out/timing.txt w]
set paths [open $out/unit_paths.rpt w]
foreach unit [lsort [dict keys $endpoints]] {
  set ends [dict get $endpoints $unit]
  set path_ends [find_timing_paths -path_delay max -to $ends -group_path_count 1]
  if {[llength $path_ends] == 0} {
    puts $summary "$unit none - - 0 0"
    continue
  }
  set path_end [lindex $path_ends 0]
  set points [get_property $path_end points]
  set levels [expr {([llength $points] - 2) / 2}]
  set start [get_full_name [get_property [lindex $points 0] pin]]
  set end [get_full_name [get_property [lindex $points end] pin]]
  set slack [get_property $path_end slack]
  set failing [llength [find_timing_paths -path_delay max -to $ends -slack_max 0 \
                          -group_path_count 100000 -endpoint_path_count 1]]
  puts $summary "$unit [format %.1f $slack] $start $end $levels $failing"
  puts $paths "==== $unit"
  close $paths
  report_checks -path_delay max -to $ends -digits 1 >> $out/unit_paths.rpt
  set paths [open $out/unit_paths.rpt a]
  puts "sta: $unit worst slack [format %.1f $slack] ps, $levels levels, $failing failing endpoints"
}
close $paths
close $summary
