# Elaboration check: no latch, loop, undriven or multiply driven net
yosys -import
set build $::env(ABX_BUILD)
set out $::env(ABX_OUT)
set defs {}
if {$build eq "edge"} { set defs {-D ABX_BUILD_EDGE} }
if {$build eq "small"} { set defs {-D ABX_BUILD_SMALL} }
set files {}
set flist [open rtl/abx_common.f]
foreach line [split [read $flist] "\n"] {
  if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
close $flist
# The feeder's transpose buffer unrolls past the frontend's default loop limit
read_slang {*}$defs --unroll-limit=200000 --top abx_top {*}$files
yosys hierarchy -check -top abx_top
yosys proc

# Find undriven nets: the frontend drives each from a buffer of an all-x constant
yosys write_rtlil $out/elab_proc.il
set il [open $out/elab_proc.il]
set undriven 0
set module ""
set in_buf 0
foreach line [split [read $il] "\n"] {
  if {[regexp {^module (\S+)} $line -> name]} { set module $name }
  if {[regexp {^\s*cell \$buf } $line]} { set in_buf 1 }
  if {[regexp {^\s*end$} $line]} { set in_buf 0 }
  if {$in_buf && [regexp {connect \\A \d+'x+$} $line]} {
    puts "undriven: $module: $line"
    incr undriven
  }
}
close $il
if {$undriven > 0} { error "elab: $undriven undriven nets" }

yosys flatten
yosys {select -assert-none t:$dlatch t:$adlatch t:$dlatchsr}
yosys check -assert
yosys tee -q -o $out/stat.txt stat
puts "elab: $build clean"
