# Gate-level synthesis against the ASAP7 slow corner, run by make synth. A
# SYNTH_MODE of list or part lists or maps the parts of a split run.
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set mode [expr {[info exists ::env(SYNTH_MODE)] ? $::env(SYNTH_MODE) : "whole"}]

# Unit boundaries, and the aggregation lanes, stay for per-unit figures
set units {tmk_regs tmk_rd tmk_mesh tmk_tcache tmk_remap tmk_lbuf tmk_cwgt tmk_vagg tmk_hagg
  tmk_sgm tmk_sel tmk_post}
set lanes {tmk_vagg_lane tmk_hagg_lane}

source syn/libs.tcl

set dont_use [concat {*}[lmap cell $dont_use_cells {list -dont_use $cell}]]

# Cell definitions, so that checks see the pin directions of mapped cells
foreach lib $std_libs {
  yosys read_liberty -lib $lib
}

# A one-unit run gets the parameters of the unit's instance in tmk_top
set params {}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach {name value} $::env(SYNTH_PARAMS) {
    lappend params -G "$name=$value"
  }
}

# Instance caching gives identical instances one module, so the sixteen lanes
# of each pass are mapped once and instantiated sixteen times
yosys read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --empty-blackboxes \
  --keep-hierarchy --disable-instance-caching=false -f syn/tmk_syn.f syn/asap7/fakeram7_bb.sv --top $top \
  {*}$params
yosys hierarchy -check -top $top

# Modules of a split run: the top, then the units, then the lanes
if {$mode eq "list"} {
  yosys tee -q -o $out/parts.txt select -list-mod \
    {*}[lmap name [concat $units $lanes] {string cat $name {$*}}]
  set handle [open $out/parts.txt]
  set names [lsearch -all -inline -not -regexp [split [read $handle] "\n"] {^$|^Warning}]
  close $handle
  set handle [open $out/parts.txt w]
  puts $handle $top
  foreach group [list $units $lanes] {
    foreach name $names {
      if {[lsearch -exact $group [lindex [split $name \$] 0]] >= 0} {
        puts $handle $name
      }
    }
  }
  close $handle
  exit 0
}

foreach unit [concat $units $lanes] {
  yosys setattr -mod -set keep_hierarchy 1 "$unit\$*"
}
yosys setattr -mod -set keep_hierarchy 1 $top

# One part: its subtree, with the next level of parts as black boxes
if {$mode eq "part"} {
  set part $::env(SYNTH_PART)
  yosys hierarchy -top $part
  set class [lindex [split $part \$] 0]
  if {$part eq $top} {
    set below [concat $units $lanes]
  } elseif {[lsearch -exact $units $class] >= 0} {
    set below $lanes
  } else {
    set below {}
  }
  foreach name $below {
    yosys blackbox "$name\$*"
  }
  set top $part
}

yosys synth -top $top -flatten -noabc
yosys opt -purge

# Technology mapping
set liberty_args [concat {*}[lmap lib $std_libs {list -liberty $lib}]]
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
# Ports of a part stay buses, as the black boxes that stand for it in the
# part above have them
if {$mode ne "part" || $top eq $::env(SYNTH_TOP)} {
  yosys splitnets -ports
}
yosys opt_clean -purge
yosys check -assert

# Area per module, standard cells and macros
yosys tee -o $out/area.rpt stat \
  {*}[concat {*}[lmap lib [concat $std_libs $macro_libs] {list -liberty $lib}]]
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
