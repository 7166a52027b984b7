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

# Modules instantiated once per MAC cell, check cell, lane or bank. The frontend
# flattens every instance, which was most of the run time and memory, so each is
# checked once on its own and stands in the whole design as a stub that keeps
# only its combinational paths from inputs to outputs.
set replicated {
  abx_array_cell rtl/array/abx_array_cell.sv
  abx_array_chk rtl/array/abx_array_chk.sv
  abx_acc_lane rtl/acc/abx_acc_lane.sv
  abx_spad_rsp rtl/spad/abx_spad_rsp.sv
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

# List the selection as names without the module prefix
proc selected {expression} {
  global out
  yosys tee -q -o $out/selection.txt select -list {*}$expression
  set handle [open $out/selection.txt]
  set names {}
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^[^/]+/(\S+)$} $line -> name]} { lappend names $name }
  }
  close $handle
  file delete $out/selection.txt
  return [lsort $names]
}

# Check each replicated module alone and find, for each output, the inputs
# that reach it without passing a register
set stubs $out/stubs.sv
set stub [open $stubs w]
foreach {module source} $replicated {
  puts "elab: $build $module"
  yosys design -reset
  read_slang {*}$defs --top $module {*}$files
  yosys hierarchy -check -top $module
  yosys proc
  check_design $module
  yosys opt_clean
  set paths {}
  foreach output [selected [list o:*]] {
    set inputs [selected [list $module/w:$output %ci*:-$registers i:* %i]]
    lappend paths $output $inputs
    if {[llength $inputs] > 0} { puts "elab: $build $module $output depends on [join $inputs {, }]" }
  }

  # Write the stub: the header, and each output as the parity of the inputs that
  # reach it, so that a loop through the module still shows in the whole design
  set text [read [set handle [open $source]]]
  close $handle
  if {![regexp "module $module\\M.*?\\n\\);" $text header]} {
    error "elab: no port list of $module in $source"
  }
  puts $stub $header
  foreach {output inputs} $paths {
    if {[llength $inputs] == 0} {
      puts $stub "  assign $output = '0;"
    } else {
      puts $stub "  assign $output = {\$bits($output){^{[join $inputs {, }]}}};"
    }
  }
  puts $stub "endmodule\n"
}
close $stub
set whole {}
foreach file $files {
  if {[lsearch -exact $replicated $file] < 0} { lappend whole $file }
}

# Check the whole design with the stubs, which are the only definitions of the
# replicated modules that it reads. The feeder's transpose buffer unrolls past the frontend's default loop limit
puts "elab: $build abx_top"
yosys design -reset
read_slang {*}$defs --unroll-limit=200000 --top abx_top {*}$whole $stubs
yosys hierarchy -check -top abx_top
yosys proc
check_design abx_top
yosys tee -q -o $out/stat.txt stat
puts "elab: $build clean"
