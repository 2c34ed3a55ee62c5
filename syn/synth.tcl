# Gate-level synthesis against the ASAP7 slow corner, run by make synth
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set lib_dir $::env(SYNTH_LIB_DIR)
set fakerams $::env(SYNTH_FAKERAMS)

set cell_libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macro_libs {}
foreach macro $fakerams {
  lappend macro_libs $lib_dir/$macro.lib
}

# Cells the ASAP7 platform keeps out of its own flow
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}

# Cell definitions, so that checks see the pin directions of mapped cells
foreach lib [concat $cell_libs [list $seq_lib]] {
  yosys read_liberty -lib $lib
}

yosys read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --empty-blackboxes \
  --keep-hierarchy -f syn/tmk_syn.f syn/asap7/fakeram7_bb.sv --top $top
yosys hierarchy -check -top $top

# Keep the unit boundaries, and the aggregation lanes, for per-unit figures
foreach unit {tmk_regs tmk_rd tmk_mesh tmk_tcache tmk_remap tmk_lbuf tmk_cwgt tmk_vagg
  tmk_vagg_lane tmk_hagg tmk_hagg_lane tmk_sel tmk_post} {
  yosys setattr -mod -set keep_hierarchy 1 "$unit\$*"
}
yosys setattr -mod -set keep_hierarchy 1 $top

yosys synth -top $top -flatten -noabc
yosys opt -purge

# Technology mapping
set liberty_args {}
foreach lib [concat $cell_libs [list $seq_lib]] {
  lappend liberty_args -liberty $lib
}
# Flops named after their outputs, for readable path reports
yosys rename -wire -suffix _reg "t:\$_*DFF*"
yosys dfflibmap -liberty $seq_lib {*}$dont_use
yosys opt
# Fanout buffering and gate sizing inside ABC, because an unbuffered netlist
# times its enable and select nets at tens of nanoseconds
set abc_script "+strash;&get -n;&st;&dch;&nf;&put;buffer -p;topo;stime -c;upsize -c {D};dnsize -c {D}"
yosys abc -D 2500 -script $abc_script {*}$liberty_args {*}$dont_use
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
yosys splitnets -ports
yosys opt_clean -purge
yosys check -assert

# Area per module, standard cells and macros
set stat_args {}
foreach lib [concat $cell_libs [list $seq_lib] $macro_libs] {
  lappend stat_args -liberty $lib
}
yosys tee -o $out/area.rpt stat {*}$stat_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
