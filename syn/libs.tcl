# ASAP7 slow-corner libraries and LEFs of make synth
set lib_dir $::env(SYNTH_LIB_DIR)
set lef_dir [file join [file dirname $lib_dir] .. lef]
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set std_libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend std_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
lappend std_libs $seq_lib
set macro_libs {}
set lefs [list $lef_dir/asap7_tech_1x_201209.lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef]
foreach macro $::env(SYNTH_FAKERAMS) {
  lappend macro_libs $lib_dir/$macro.lib
  lappend lefs $lef_dir/$macro.lef
}

# Cells the ASAP7 platform keeps out of its own flow
set dont_use_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
