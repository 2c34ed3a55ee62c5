# Equivalence of a layout row's unit then (at the commit of its layout run)
# and now (this tree), for make layout-carry, run in the row's folder
yosys -import
set instance $::env(CARRY_INSTANCE)
set level $::env(CARRY_LEVEL)
set lib_dir $::env(CARRY_FLOW)/platforms/asap7/lib/NLDM

proc file_text {path} {
  set file [open $path]
  set text [read $file]
  close $file
  return $text
}

proc port_width {text port} {
  if {[regexp "input \\\[(\\d+):0\\\] $port;" $text -> msb]} {
    return [expr {$msb + 1}]
  }
  return 0
}

regexp {module (\S+)\(} [file_text then/netlist.v] -> then_top
regexp {module (\S+)\(} [file_text now/netlist.v] -> top

# The elaborated RTL that the flow's synthesis starts from, flattened into
# one module. Under a former layout wrapper the part itself is taken.
proc flow_rtl {side path top instance} {
  design -reset
  read_rtlil $path
  if {$instance ne ""} {
    regexp "cell (\\S+) \\\\$instance\n" [file_text $path] -> top
  }
  hierarchy -top $top
  yosys proc
  flatten
  opt_clean
  yosys rename $top $side
  design -stash $side
}

if {$level eq "netlist"} {
  # The two netlists with the cell functions of the flow's slow-corner libraries
  foreach lib [glob $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz \
                 $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] {
    read_liberty -ignore_miss_func $lib
  }
  read_verilog then/netlist.v
  yosys rename $then_top gold
  read_verilog now/netlist.v
  yosys rename $top gate
} else {
  flow_rtl gold [glob then/results/asap7/*/base/1_1_yosys_canonicalize.rtlil] $then_top $instance
  flow_rtl gate [glob now/results/asap7/*/base/1_1_yosys_canonicalize.rtlil] $top ""
  design -reset
  design -copy-from gold -as gold gold
  design -copy-from gate -as gate gate
}

# A frame configuration that gained FLOOR of UNIQUENESS (margin_floor) since
# the layout run: the older cfg_i bits from the field's position up move up by
# its width, and the field itself drives nothing in the older design
set then_width [port_width [file_text then/netlist.v] cfg_i]
set now_width [port_width [file_text now/netlist.v] cfg_i]
if {$then_width != $now_width} {
  set probe [open floor_probe.sv w]
  puts $probe "module floor_probe import tmk_pkg::*; (output tmk_frame_cfg_t cfg_o);"
  puts $probe "  always_comb begin cfg_o = '0; cfg_o.margin_floor = '1; end"
  puts $probe "endmodule"
  close $probe
  design -push
  read_slang $::env(CARRY_ROOT)/rtl/tmk_pkg.sv floor_probe.sv --top floor_probe
  yosys proc
  set bits [lindex [tee -q -s result.string eval -show cfg_o floor_probe] end]
  design -pop
  regexp {'([01]+)} $bits -> bits
  set low [expr {[string length $bits] - 1 - [string last 1 $bits]}]
  set field [expr {[string last 1 $bits] - [string first 1 $bits] + 1}]
  if {$now_width != [string length $bits] || $now_width != $then_width + $field} {
    error "cfg_i of $then_width and $now_width bits does not differ by margin_floor ($field bits)"
  }
  log "carry: cfg_i bits $low and up moved up by $field (margin_floor)"
  yosys cd gold
  yosys rename cfg_i cfg_then
  delete -port w:cfg_then
  add -input cfg_i $now_width
  connect -nomap -set cfg_then "cfg_i\[[expr {$now_width - 1}]:[expr {$low + $field}]\],cfg_i\[[expr {$low - 1}]:0\]"
  yosys cd
}

# Macros become cut points, their outputs shared inputs and their inputs
# compared outputs. Nets are paired by name, including the ones that
# synthesis numbered, and a pair of unrelated nets fails the proof.
foreach lib [glob $lib_dir/fakeram7_*.lib] {
  read_liberty -lib $lib
}
setattr -mod -unset top
flatten
async2sync
expose -evert t:fakeram7_*
select -assert-none t:fakeram7_*
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple
equiv_induct
equiv_status -assert
log "carry: equivalent ($level)"
