# Synthesis of the gate-level build for ASAP7
yosys -import
set out $::env(ABX_OUT)
source syn/synth_steps.tcl

# Sources and plain libraries
set files [abx_sources]
set abc_libs [abx_plain_libs $out]

# Read the design with its hierarchy kept, so that a repeated module is
# mapped once
puts "gl_synth: reading"
foreach lib $abc_libs { read_liberty -lib $lib }
abx_read -D ABX_BUILD_GL --top abx_top {*}$files
hierarchy -check -top abx_top
abx_keep_votes

# Coarse synthesis. The RAM wrappers keep their memories unmapped, so that the
# netlist holds them as behavioural arrays in place of the platform's macros.
puts "gl_synth: coarse"
abx_coarse {-top abx_top}
opt -fast -full
abx_map_adders

# Keep every synchronous reset as one gate at its flop's D input. Left to ABC,
# a reset was folded into reconvergent logic such as r & ~r, which holds X
# through reset in a simulation that starts from X (the read pointer of a
# FIFO in post-processing never left X).
dfflegalize -cell {$_DFF_P_} x -cell {$_SDFF_P??_} x
techmap -map syn/gl_reset_map.v

# Map to ASAP7 cells
abx_map_cells gl_synth $abc_libs

# Every cell but the RAM arrays must be a library cell
select -assert-none t:\$* t:\$mem_v2 %d
tee -q -o $out/memories.txt select -list t:\$mem_v2

# Reports and netlist
set stat_libs {}
foreach lib $abc_libs { lappend stat_libs -liberty $lib }
tee -q -o $out/stat.txt stat -top abx_top {*}$stat_libs

# Take the cell count of the whole hierarchy from the report
set report [open $out/stat.txt]
set cells ""
foreach line [split [read $report] "\n"] {
  if {[regexp {^\s+([0-9]+)\s+\S+ abx_top$} $line - count]} { set cells $count }
}
close $report
if {$cells eq ""} { error "gl_synth: no cell count for abx_top in the report" }
set report [open $out/memories.txt]
set memories [llength [split [string trim [read $report]] "\n"]]
close $report
set summary [open $out/cells.txt w]
puts $summary "gl_synth: cells $cells, of which $memories are RAM arrays"
close $summary
write_verilog -noattr $out/abx_top.v.part
file rename -force $out/abx_top.v.part $out/abx_top.v
puts "gl_synth: netlist written"
