# Hierarchical synthesis for ASAP7
yosys -import
set build $::env(ABX_BUILD)
set out $::env(ABX_OUT)
source syn/asap7.tcl

# The part to synthesize: the shared modules, one unit's module, or the top
# with every unit as a black box. Each part is its own run, so that the
# server build fits in memory.
set part $::env(ABX_PART)
set unit_modules $::env(ABX_UNITS)

# Modules without parameters that repeat. Each is elaborated once as its own
# top and taken as a black box elsewhere, so it is also synthesized once.
set shared {abx_array_cell abx_array_chk abx_acc_lane abx_post_lane
            abx_post_fp_mul abx_spad_bank abx_spad_enc abx_spad_rsp abx_ras_ctx
            abx_ras_queue abx_csr_queue abx_rdma_gen abx_feed_port}

# Swap the behavioural RAM models for the synthesis bodies
set defs {}
if {$build eq "edge"} { set defs {-D ABX_BUILD_EDGE} }
if {$build eq "small"} { set defs {-D ABX_BUILD_SMALL} }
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

# Read the cells as black boxes, then the part
puts "synth: reading $build $part"
foreach lib [concat $abc_libs $macro_libs] { read_liberty -lib $lib }
set black {}
foreach module $shared { lappend black --blackboxed-module $module }
set tops {}
foreach module $shared { lappend tops --top $module }
# Only the arrays of the RAM wrappers are taken as memories, every other
# array is read as flops. The transpose buffers are written element by
# element, thousands of write ports that the memory passes take hours over.
set slang_args [list --keep-hierarchy --no-implicit-memories --unroll-limit=200000 {*}$defs]
if {$part eq "shared"} {
  read_slang {*}$slang_args {*}$tops {*}$black {*}$files
  # Keep every shared module, not only the one taken as the top
  setattr -mod -unset top *
  set top_args {}
} elseif {$part eq "top"} {
  foreach module $unit_modules { lappend black --blackboxed-module $module }
  read_slang {*}$slang_args --top abx_top {*}$black {*}$files
  set top_args {-top abx_top}
} else {
  read_slang {*}$slang_args --top $part {*}$black {*}$files
  set top_args [list -top $part]
}

# The frontend copies a black box's local parameters onto its instances.
# Drop them, because the shared module or unit has none.
foreach module [concat $shared $unit_modules] {
  set first [lindex [split [yosys tee -q -s result.string select -list t:$module] "\n"] 0]
  if {$first eq ""} { continue }
  set dumped [yosys tee -q -s result.string dump $first]
  foreach {- name} [regexp -all -inline {parameter \\(\S+)} $dumped] {
    setparam -unset $name t:$module
  }
}
hierarchy -check {*}$top_args

# Mark the flops behind a register with the keep attribute, so that the
# copies of a voted register are not merged into one
setattr -set keep 1 w:* a:keep %i %ci1 t:\$*dff* %i

# Coarse synthesis, RAMs to macros, fine synthesis
puts "synth: coarse"
# SAT-based sharing is left out, because it takes most of the run time.
# Multipliers are built as Booth-encoded trees. Only the RAM wrappers go to
# macros. Every other array stays flops.
synth {*}$top_args -noshare -booth -run begin:fine
tee -q -o $out/parts/$part.memories.txt memory_libmap -force-params -lib syn/abx_ram_lib.txt abx_ram_sp* abx_ram_1r1w*
techmap -map syn/abx_ram_map.v
puts "synth: fine"
opt -fast -full
memory_map
opt -full
# Build carry chains as Kogge-Stone prefix trees, because with the default
# map ABC folds long carries back into a ripple of majority gates
techmap -map +/techmap.v -map +/choices/kogge-stone.v
opt -fast
chformal -remove
delete t:\$print

# Map to ASAP7 cells
puts "synth: mapping"
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero
set lib_args {}
foreach lib $abc_libs { lappend lib_args -liberty $lib }
abc -D 1740 {*}$lib_args {*}$dont_use_args
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
check -assert -mapped

# Reports and netlist. The netlist is renamed into place last, so that a run
# that is stopped leaves no part behind.
set stat_libs {}
foreach lib [concat $abc_libs $macro_libs] { lappend stat_libs -liberty $lib }
tee -q -o $out/parts/$part.stat.json stat -json {*}$stat_libs
tee -q -o $out/parts/$part.stat.txt stat {*}$stat_libs
write_verilog -noattr -noexpr -nohex -nodec $out/parts/$part.v.part
file rename -force $out/parts/$part.v.part $out/parts/$part.v
puts "synth: $build $part netlist written"
