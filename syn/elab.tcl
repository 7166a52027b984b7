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

# Modules instantiated once per MAC cell or lane. The frontend flattens every
# instance, which was most of the run time, so each is checked once on its own
# and stands as a blackbox in the whole design.
set replicated {
  abx_array_cell rtl/array/abx_array_cell.sv
  abx_post_lane rtl/post/abx_post_lane.sv
}

# Register cell types, where a combinational path ends
set registers {$dff,$adff,$sdff,$dffe,$adffe,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$mem_v2}

# Run the checks on the design in memory
proc check_design {tag} {
  global out

  # Find undriven nets: the frontend drives each from a buffer of an all-x constant
  yosys write_rtlil $out/$tag.il
  set il [open $out/$tag.il]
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
  file delete $out/$tag.il
  if {$undriven > 0} { error "elab: $tag: $undriven undriven nets" }

  yosys flatten
  yosys {select -assert-none t:$dlatch t:$adlatch t:$dlatchsr}
  yosys check -assert
}

# Check each replicated module alone, and that every path from one of its
# inputs to one of its outputs passes a register, so no loop can run through
# its blackbox in the whole design
foreach {module source} $replicated {
  puts "elab: $build $module"
  yosys design -reset
  read_slang {*}$defs --top $module {*}$files
  yosys hierarchy -check -top $module
  yosys proc
  check_design $module
  yosys opt_clean
  yosys select -assert-none i:* %co*:-$registers o:* %i
}

# Write a blackbox of each replicated module: its header with an empty body
set stubs $out/blackboxes.sv
set stub [open $stubs w]
set whole {}
foreach file $files {
  if {[lsearch -exact $replicated $file] < 0} { lappend whole $file }
}
foreach {module source} $replicated {
  set text [read [set handle [open $source]]]
  close $handle
  if {![regexp "module $module\\M.*?\\n\\);" $text header]} {
    error "elab: no port list of $module in $source"
  }
  puts $stub "(* blackbox *)\n$header\nendmodule\n"
}
close $stub

# Check the whole design around the blackboxes
# The feeder's transpose buffer unrolls past the frontend's default loop limit
puts "elab: $build abx_top"
yosys design -reset
read_slang {*}$defs --empty-blackboxes --unroll-limit=200000 --top abx_top {*}$whole $stubs
yosys hierarchy -check -top abx_top
yosys proc
check_design abx_top
foreach {module source} $replicated {
  yosys select -assert-min 1 t:$module
}
yosys tee -q -o $out/stat.txt stat
puts "elab: $build clean"
