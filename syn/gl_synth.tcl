# Synthesis of the gate-level build for ASAP7
yosys -import
set out $::env(ABX_OUT)
source syn/asap7.tcl

# Swap the behavioural RAM models for the synthesis bodies
set files {}
set flist [open rtl/abx_common.f]
foreach line [split [read $flist] "\n"] {
  set file [string trim $line]
  if {$file eq ""} { continue }
  if {[file tail $file] in {abx_ram_sp.sv abx_ram_1r1w.sv}} {
    set file syn/[file tail $file]
  }
  lappend files $file
}
close $flist

# Unzip the libraries once, because ABC reads plain Liberty only
file mkdir $out/lib
set abc_libs {}
foreach lib $std_libs {
  set plain $out/lib/[file rootname [file tail $lib]]
  if {[file extension $lib] eq ".gz"} {
    if {![file exists $plain]} { exec gzip -dc $lib > $plain }
    lappend abc_libs $plain
  } else {
    lappend abc_libs $lib
  }
}
set dont_use_args {}
foreach cell $dont_use { lappend dont_use_args -dont_use $cell }

# Read the design with its hierarchy kept, so that a repeated module is
# mapped once. Only the arrays of the RAM wrappers become memories.
puts "gl_synth: reading"
foreach lib $abc_libs { read_liberty -lib $lib }
read_slang --keep-hierarchy --no-implicit-memories --unroll-limit=200000 -D ABX_BUILD_GL \
  --top abx_top {*}$files
hierarchy -check -top abx_top
setattr -set keep 1 w:* a:keep %i %ci1 t:\$*dff* %i

# Coarse synthesis. The RAM wrappers keep their memories unmapped, so that the
# netlist holds them as behavioural arrays in place of the platform's macros.
puts "gl_synth: coarse"
synth -top abx_top -noshare -booth -run begin:fine
opt -fast -full
techmap -map +/techmap.v -map +/choices/kogge-stone.v
opt -fast

# Keep every synchronous reset as one gate at its flop's D input. Left to ABC,
# a reset was folded into reconvergent logic such as r & ~r, which holds X
# through reset in a simulation that starts from X (the read pointer of a
# FIFO in post-processing never left X).
dfflegalize -cell {$_DFF_P_} x -cell {$_SDFF_P??_} x
techmap -map syn/gl_reset_map.v
chformal -remove
delete t:\$print

# Map to ASAP7 cells
puts "gl_synth: mapping"
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero
set lib_args {}
foreach lib $abc_libs { lappend lib_args -liberty $lib }
abc -D 1740 {*}$lib_args {*}$dont_use_args
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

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
