# Hierarchical synthesis for ASAP7
yosys -import
set build $::env(ABX_BUILD)
set out $::env(ABX_OUT)
source syn/synth_steps.tcl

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

# Defines, sources and plain libraries of the build
set defs {}
if {$build eq "edge"} { set defs {-D ABX_BUILD_EDGE} }
if {$build eq "small"} { set defs {-D ABX_BUILD_SMALL} }
set files [abx_sources]
set abc_libs [abx_plain_libs $out]

# Read the cells as black boxes, then the part
puts "synth: reading $build $part"
foreach lib [concat $abc_libs $macro_libs] { read_liberty -lib $lib }
set black {}
foreach module $shared { lappend black --blackboxed-module $module }
set tops {}
foreach module $shared { lappend tops --top $module }
if {$part eq "shared"} {
  abx_read {*}$defs {*}$tops {*}$black {*}$files
  # Keep every shared module, not only the one taken as the top
  setattr -mod -unset top *
  set top_args {}
} elseif {$part eq "top"} {
  foreach module $unit_modules { lappend black --blackboxed-module $module }
  abx_read {*}$defs --top abx_top {*}$black {*}$files
  set top_args {-top abx_top}
} else {
  abx_read {*}$defs --top $part {*}$black {*}$files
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

abx_keep_votes

# Coarse synthesis, RAMs to macros, fine synthesis. Only the RAM wrappers go
# to macros, and every other array stays flops.
puts "synth: coarse"
abx_coarse $top_args
tee -q -o $out/parts/$part.memories.txt memory_libmap -force-params -lib syn/abx_ram_lib.txt abx_ram_sp* abx_ram_1r1w*
techmap -map syn/abx_ram_map.v
puts "synth: fine"
opt -fast -full
memory_map
opt -full
abx_map_adders

# Map to ASAP7 cells
abx_map_cells synth $abc_libs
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
