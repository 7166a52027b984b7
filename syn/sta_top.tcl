# Static timing of the whole design from the buffered units
set out $::env(ABX_OUT)
source syn/asap7.tcl
source syn/sta_paths.tcl

# Read the libraries, the timing models of the repeated modules, each
# buffered unit and the top from its own synthesis part
foreach lib [concat $std_libs $macro_libs] { read_liberty $lib }
set models $::env(ABX_MODELS)
foreach model $models { read_liberty $out/timing/$model.lib }
set units [open $out/units.txt]
foreach line [split [read $units] "\n"] {
  if {[llength $line] != 2} { continue }
  set unit [lindex $line 0]
  if {![file exists $out/timing/$unit.v]} {
    puts "sta: no buffered netlist of $unit"
    exit 1
  }
  read_verilog $out/timing/$unit.v
}
close $units
read_verilog $out/parts/top.v
link_design abx_top

# The port delays of the constraints apply at the ports of the top only, so
# every path between units runs from its own driver to its own load
read_sdc syn/abx.sdc
puts "sta: whole design, [llength [get_cells -hierarchical *]] cells"

# Worst paths of the whole design, one for each pair of start and end unit,
# taken from every failing endpoint or else from the worst 5,000
set summary [open $out/timing/top.txt w]
set seen {}
set pair_ends {}
set path_ends [find_timing_paths -path_delay max -slack_max 0 -group_path_count 10000000 -endpoint_path_count 1]
set failing [llength $path_ends]
if {$failing == 0} {
  set path_ends [find_timing_paths -path_delay max -group_path_count 5000 -endpoint_path_count 1]
}
foreach path_end $path_ends {
  set points [get_property $path_end points]
  set start [get_full_name [get_property [lindex $points 0] pin]]
  set end [get_full_name [get_property [lindex $points end] pin]]
  set key {}
  foreach pin [list $start $end] {
    lappend key [regsub {\[\d+\]$} [lindex [split $pin /] 0] {}]
  }
  if {[lsearch -exact $seen $key] >= 0} { continue }
  lappend seen $key
  set slack [format %.1f [get_property $path_end slack]]
  puts $summary "path $slack [logic_levels $points $models] [register_name $start] [register_name $end]"
  lappend pair_ends $end
  if {[llength $seen] == 40} { break }
}
puts $summary "failing $failing"
puts $summary "tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $summary "hold [sta::format_time [sta::worst_slack_cmd min] 1]"

# Worst setup and hold slack from the reset input, and the worst reset path
# into each unit
set reset_port [get_ports i_rst_n]
set reset_slacks {}
foreach delay {max min} tag {reset_path reset_hold_path} {
  set seen {}
  set path_ends [find_timing_paths -from $reset_port -path_delay $delay -group_path_count 5000 -endpoint_path_count 1]
  if {[llength $path_ends] == 0} {
    lappend reset_slacks untimed
    continue
  }
  lappend reset_slacks [format %.1f [get_property [lindex $path_ends 0] slack]]
  foreach path_end $path_ends {
    set points [get_property $path_end points]
    set end [get_full_name [get_property [lindex $points end] pin]]
    set key [regsub {\[\d+\]$} [lindex [split $end /] 0] {}]
    if {[lsearch -exact $seen $key] >= 0} { continue }
    lappend seen $key
    set slack [format %.1f [get_property $path_end slack]]
    puts $summary "$tag $slack [logic_levels $points $models] i_rst_n [register_name $end]"
  }
}
puts $summary "reset $reset_slacks"
close $summary
report_checks -from $reset_port -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1 \
  > $out/timing/top.reset.rpt
report_checks -from $reset_port -path_delay min -group_path_count 3 -fields {fanout cap slew} -digits 1 \
  >> $out/timing/top.reset.rpt
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 > $out/timing/top.paths.rpt

# Report the worst path of each of the first ten pairs
set pairs [open $out/timing/top.pairs.rpt w]
close $pairs
foreach end [lrange $pair_ends 0 9] {
  set target [get_pins -quiet $end]
  if {[llength $target] == 0} { set target [get_ports $end] }
  report_checks -to $target -path_delay max -fields {fanout cap slew} -digits 1 >> $out/timing/top.pairs.rpt
}
puts "sta: whole design worst slack [sta::format_time [sta::worst_slack_cmd max] 1] ps, $failing failing endpoints,\
 reset setup [lindex $reset_slacks 0] hold [lindex $reset_slacks 1]"
