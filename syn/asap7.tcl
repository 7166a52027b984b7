# ASAP7 libraries at the slow corner

set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM

# Standard cells, RVT, SS corner
set std_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]
set dff_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# RAM macros named in abx_ram_map.v
set macro_libs {}
foreach name {fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram_256x128
              fakeram_256x64 fakeram7_128x64 fakeram7_256x34 fakeram7_256x32
              fakeram_32x46 fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64
              fakeregfile_32x46} {
  lappend macro_libs $lib_dir/$name.lib
}

# Cells the platform keeps out of synthesis
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Cell views for the buffering step
set lef_dir $platform_dir/lef
set tech_lef $lef_dir/asap7_tech_1x_201209.lef
set std_lefs [list $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef]
set macro_lefs {}
foreach lib $macro_libs {
  lappend macro_lefs $lef_dir/[file rootname [file tail $lib]].lef
}

# Fanout limit for the buffer trees built before placement
set max_fanout 16
