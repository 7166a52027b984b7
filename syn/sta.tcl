# Static timing of the synthesized netlist at the slow corner
set out $::env(ABX_OUT)
source syn/asap7.tcl

# The platform's cells carry timing groups on output ports, harmless here
suppress_msg 1212

# Read the cell views, the libraries and the netlist
read_lef $tech_lef
foreach lef [concat $std_lefs $macro_lefs] { read_lef $lef }
foreach lib [concat $std_libs $macro_libs] { read_liberty $lib }
read_verilog $out/abx_top.v
link_design abx_top
read_sdc syn/abx.sdc
source $platform_dir/setRC.tcl

# Unbuffered nets before repair
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv_unbuffered.rpt
report_worst_slack -max -digits 1

# Build buffer trees and size drivers without placement, so that what still
# fails is logic depth. Wire load is not known yet and is left out.
puts "sta: buffering high-fanout nets"
set_max_fanout $max_fanout [current_design]
repair_design -pre_placement
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt

# Whole design
report_checks -path_delay max -fields {fanout cap slew} -digits 1 > $out/worst_max.rpt
report_checks -path_delay min -digits 1 > $out/worst_min.rpt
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

# Worst setup path per unit: slack, start, end and logic depth without buffers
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
  set levels 0
  foreach point [lrange $points 1 end-1] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output"} { continue }
    set cell_name [get_property [get_cells -of_objects $pin] ref_name]
    if {![regexp {^(BUF|DFF|fake)} $cell_name]} { incr levels }
  }
  set start [get_full_name [get_property [lindex $points 0] pin]]
  set end [get_full_name [get_property [lindex $points end] pin]]
  set slack [get_property $path_end slack]
  set failing [llength [find_timing_paths -path_delay max -to $ends -slack_max 0 \
                          -group_path_count 100000 -endpoint_path_count 1]]
  puts $summary "$unit [format %.1f $slack] $start $end $levels $failing"
  puts $paths "==== $unit"
  close $paths
  report_checks -path_delay max -to $ends -fields {fanout cap slew} -digits 1 >> $out/unit_paths.rpt
  set paths [open $out/unit_paths.rpt a]
  puts "sta: $unit worst slack [format %.1f $slack] ps, $levels levels, $failing failing endpoints"
}
close $paths
close $summary
