# Synthesis steps for ASAP7
source syn/asap7.tcl

# List the sources, with the synthesis bodies of the RAM wrappers in place of
# the behavioural models
proc abx_sources {} {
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
  return $files
}

# Unzip the libraries once into the output folder, because ABC reads plain
# Liberty only
proc abx_plain_libs {out} {
  global std_libs
  file mkdir $out/lib
  set plain_libs {}
  foreach lib $std_libs {
    set plain $out/lib/[file rootname [file tail $lib]]
    if {[file extension $lib] eq ".gz"} {
      if {![file exists $plain]} { exec gzip -dc $lib > $plain }
      lappend plain_libs $plain
    } else {
      lappend plain_libs $lib
    }
  }
  return $plain_libs
}

# Read the sources with the hierarchy kept. Only the arrays of the RAM
# wrappers are taken as memories, every other array is read as flops. The
# transpose buffers are written element by element, thousands of write ports
# that the memory passes take hours over.
proc abx_read {args} {
  read_slang --keep-hierarchy --no-implicit-memories --unroll-limit=200000 {*}$args
}

# Mark the flops behind a register with the keep attribute, so that the
# copies of a voted register are not merged into one
proc abx_keep_votes {} {
  setattr -set keep 1 w:* a:keep %i %ci1 t:\$*dff* %i
}

# Run the coarse steps. SAT-based sharing is left out, because it takes most
# of the run time. Multipliers are built as Booth-encoded trees.
proc abx_coarse {top_args} {
  synth {*}$top_args -noshare -booth -run begin:fine
}

# Build carry chains as Kogge-Stone prefix trees, because with the default
# map ABC folds long carries back into a ripple of majority gates
proc abx_map_adders {} {
  techmap -map +/techmap.v -map +/choices/kogge-stone.v
  opt -fast
}

# Drop the checks and map the logic to ASAP7 cells
proc abx_map_cells {tag plain_libs} {
  global dff_lib dont_use
  chformal -remove
  delete t:\$print

  puts "$tag: mapping"
  set dont_use_args {}
  foreach cell $dont_use { lappend dont_use_args -dont_use $cell }
  dfflibmap -liberty $dff_lib {*}$dont_use_args
  opt
  setundef -zero
  set lib_args {}
  foreach lib $plain_libs { lappend lib_args -liberty $lib }
  abc -D 1740 {*}$lib_args {*}$dont_use_args
  splitnets
  opt_clean -purge
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
}
