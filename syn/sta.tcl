# Static timing of one unit's netlist at the slow corner
set out $::env(ABX_OUT)
set unit $::env(ABX_UNIT)
set module $::env(ABX_MODULE)
source syn/asap7.tcl
source syn/sta_paths.tcl

# The platform's cells carry timing groups on output ports, harmless here
suppress_msg 1212

# Repeated modules timed earlier, which a unit takes as timing models
set models {}
if {[info exists ::env(ABX_MODELS)]} { set models $::env(ABX_MODELS) }
set model_lefs {}
set model_libs {}
foreach model $models {
  lappend model_lefs $out/timing/$model.lef
  lappend model_libs $out/timing/$model.lib
}

# Read the cell views, the libraries and the synthesis part that holds the
# module, which is then linked as its own top
read_lef $tech_lef
foreach lef [concat $std_lefs $macro_lefs $model_lefs] { read_lef $lef }
foreach lib [concat $std_libs $macro_libs $model_libs] { read_liberty $lib }
read_verilog $::env(ABX_NETLIST)
link_design $module
read_sdc syn/abx.sdc
source $platform_dir/setRC.tcl
file mkdir $out/timing
puts "sta: $unit ($module), [llength [get_cells -hierarchical *]] cells"

# Unbuffered figure, for comparison with earlier runs
set unbuffered [sta::format_time [sta::worst_slack_cmd max] 1]

# Buffer every port, then build buffer trees and size drivers without
# placement, so that what still fails is logic depth. The port buffers give
# an input net of thousands of loads its own tree, which the whole design
# relies on, because there a unit input is driven by a flop of another unit.
# Wire load is not known yet and is left out.
buffer_ports -inputs -outputs -buffer_cell BUFx2_ASAP7_75t_R
set_max_fanout $max_fanout [current_design]
repair_design -pre_placement
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/timing/$unit.drv.rpt

# Keep the buffered unit for the timing of the whole design
write_verilog $out/timing/$unit.v

# Write a repeated module's timing model and a bare abstract view of it, so
# that the unit around it is timed without flattening every copy. The model
# holds the boundary arcs only, and the paths inside are timed here.
if {[info exists ::env(ABX_MODEL)] && $::env(ABX_MODEL)} {
  write_timing_model -library_name $module -cell_name $module $out/timing/$module.lib
  set area 0.0
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    set area [expr {$area + [$master getWidth] * [$master getHeight] / 1e6}]
  }
  set side [format %.3f [expr {max(sqrt($area), 1.0)}]]
  set lef [open $out/timing/$module.lef w]
  puts $lef "VERSION 5.7 ;\nBUSBITCHARS \"\[\]\" ;\nMACRO $module\n  CLASS BLOCK ;"
  puts $lef "  ORIGIN 0 0 ;\n  SIZE $side BY $side ;"
  # Place the pins in rows of a 48 nm grid
  set pitch 0.048
  set row_pins [expr {max(int($side / $pitch), 1)}]
  set offset 0
  foreach port [concat [all_inputs] [all_outputs]] {
    set name [get_full_name $port]
    set direction [expr {[get_property $port direction] eq "input" ? "INPUT" : "OUTPUT"}]
    set x [format %.3f [expr {($offset % $row_pins) * $pitch}]]
    set y [format %.3f [expr {($offset / $row_pins) * $pitch}]]
    puts $lef "  PIN $name\n    DIRECTION $direction ;\n    USE SIGNAL ;\n    PORT\n      LAYER M4 ;"
    puts $lef "        RECT $x $y [format %.3f [expr {$x + 0.024}]] [format %.3f [expr {$y + 0.024}]] ;"
    puts $lef "    END\n  END $name"
    incr offset
  }
  puts $lef "END $module\nEND LIBRARY"
  close $lef
}

# Write the worst paths, one for each pair of start and end module with lane
# and generate indices ignored, and their logic depth without buffers, flops
# and timing models
proc write_paths {summary tag path_ends models} {
  set seen {}
  foreach path_end $path_ends {
    set points [get_property $path_end points]
    set start [get_full_name [get_property [lindex $points 0] pin]]
    set end [get_full_name [get_property [lindex $points end] pin]]
    set key {}
    foreach pin [list $start $end] {
      lappend key [regsub -all {\[\d+\]} [file dirname [file dirname $pin]] {}]
    }
    if {[lsearch -exact $seen $key] >= 0} { continue }
    lappend seen $key
    set slack [format %.1f [get_property $path_end slack]]
    puts $summary "$tag $slack [logic_levels $points $models] [register_name $start] [register_name $end]"
    if {[llength $seen] == 10} { break }
  }
}

set summary [open $out/timing/$unit.txt w]
puts $summary "unbuffered $unbuffered"
write_paths $summary path [find_timing_paths -path_delay max -group_path_count 2000 -endpoint_path_count 1] $models
close $summary
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1 > $out/timing/$unit.paths.rpt

# Failing endpoints and total negative slack
set failing [llength [find_timing_paths -path_delay max -slack_max 0 \
                        -group_path_count 1000000 -endpoint_path_count 1]]
set summary [open $out/timing/$unit.txt a]
puts $summary "failing $failing"

# Worst paths that start and end at a flop, RAM macro or timing model of the
# unit. Paths from and to unit ports carry the full port delays of the
# constraints, and the whole design times them again from their own drivers
# and loads, so these are the figures that a fix inside the unit must meet.
set sequential [concat [all_registers] [get_cells -hierarchical -quiet -filter "ref_name=~fake*"]]
foreach model $models {
  set sequential [concat $sequential [get_cells -hierarchical -quiet -filter "ref_name==$model"]]
}
set internal {}
if {[llength $sequential] > 0} {
  set internal [find_timing_paths -from $sequential -to $sequential -path_delay max \
                  -group_path_count 1 -endpoint_path_count 1]
}
if {[llength $internal] == 0} {
  puts $summary "internal none"
} else {
  puts $summary "internal [format %.1f [get_property [lindex $internal 0] slack]]"
  write_paths $summary internal_path [find_timing_paths -from $sequential -to $sequential -path_delay max \
                                        -group_path_count 2000 -endpoint_path_count 1] $models
  report_checks -from $sequential -to $sequential -path_delay max -group_path_count 3 \
    -fields {fanout cap slew} -digits 1 > $out/timing/$unit.internal.rpt
}
puts $summary "tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $summary "hold [sta::format_time [sta::worst_slack_cmd min] 1]"

# Worst setup and hold slack from the reset input through its buffer tree.
# A module whose reset reaches no endpoint shows none, and one whose reset
# paths are not timed shows untimed, which the table fails.
set reset_slacks {none none}
set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port] > 0 && [llength [get_fanout -from $reset_port -endpoints_only -flat]] > 0} {
  set reset_slacks {}
  foreach delay {max min} {
    set worst [find_timing_paths -from $reset_port -path_delay $delay -group_path_count 1 -endpoint_path_count 1]
    if {[llength $worst] == 0} {
      lappend reset_slacks untimed
    } else {
      lappend reset_slacks [format %.1f [get_property [lindex $worst 0] slack]]
    }
  }
  write_paths $summary reset_path [find_timing_paths -from $reset_port -path_delay max \
                                     -group_path_count 2000 -endpoint_path_count 1] $models
  write_paths $summary reset_hold_path [find_timing_paths -from $reset_port -path_delay min \
                                          -group_path_count 2000 -endpoint_path_count 1] $models
  report_checks -from $reset_port -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1 \
    > $out/timing/$unit.reset.rpt
  report_checks -from $reset_port -path_delay min -group_path_count 3 -fields {fanout cap slew} -digits 1 \
    >> $out/timing/$unit.reset.rpt
}
puts $summary "reset $reset_slacks"
close $summary
puts "sta: $unit worst slack [sta::format_time [sta::worst_slack_cmd max] 1] ps, $failing failing endpoints,\
 reset setup [lindex $reset_slacks 0] hold [lindex $reset_slacks 1]"
