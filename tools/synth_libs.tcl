# ASAP7 slow-corner libraries of the installed flow

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs [list \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]

# Cells that the platform does not place
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# RAM macros of the wrappers, read after the cells because the first library sets the time unit
set macros {
    fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram_256x128 fakeram7_2048x39
    fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
}
set macro_libs {}
foreach macro $macros { lappend macro_libs $lib_dir/$macro.lib }
