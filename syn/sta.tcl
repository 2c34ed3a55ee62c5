# Setup timing of the synthesized netlist at the ASAP7 slow corner, run by make synth
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set lib_dir $::env(SYNTH_LIB_DIR)
set paths_per_unit 4

foreach group {AO INVBUF OA SIMPLE} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz] {
    read_liberty $lib
  }
}
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
foreach macro $::env(SYNTH_FAKERAMS) {
  read_liberty $lib_dir/$macro.lib
}

# Under openroad the netlist is first buffered and sized without placement,
# which plain OpenSTA cannot do
set repair [expr {[llength [info commands repair_design]] > 0}]
if {$repair} {
  set lef_dir [file join [file dirname $lib_dir] .. lef]
  read_lef $lef_dir/asap7_tech_1x_201209.lef
  read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
  foreach macro $::env(SYNTH_FAKERAMS) {
    read_lef $lef_dir/$macro.lef
  }
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/pnr/constraint.sdc

# ABC buffers long nets as chains, so its buffers are replaced by trees
if {$repair} {
  remove_buffers
  repair_design -pre_placement
}

# Worst path to every endpoint, filed under the instance below the top that
# holds the endpoint (the top itself for its own flops and output ports)
set ends [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
set units {}
foreach path_end $ends {
  set endpoint [get_property $path_end endpoint]
  set pin [get_full_name $endpoint]
  set parts [split $pin /]
  set unit [expr {[llength $parts] > 2 ? [lindex $parts 0] : $top}]
  set slack [get_property $path_end slack]
  if {![dict exists $units $unit]} {
    dict set units $unit [dict create worst $slack failing 0 total 0.0 endpoints 0 paths {} buses {} \
      flops NaN]
  }
  dict with units $unit {
    incr endpoints
    if {$slack < 0} {
      incr failing
      set total [expr {$total + $slack}]
    }
    # One path per bus, so that the list shows distinct logic
    regsub -all {\[[0-9]+\]} $pin {} bus
    if {[llength $paths] < $paths_per_unit && [lsearch -exact $buses $bus] < 0} {
      lappend buses $bus
      lappend paths $endpoint
    }
  }
}

# Worst flop to flop path, free of the port budgets
set ends [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 1000000 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -sort_by_slack]
foreach path_end $ends {
  set parts [split [get_full_name [get_property $path_end endpoint]] /]
  set unit [expr {[llength $parts] > 2 ? [lindex $parts 0] : $top}]
  if {[dict exists $units $unit] && [dict get $units $unit flops] eq "NaN"} {
    dict set units $unit flops [get_property $path_end slack]
  }
}

puts "== summary $top"
puts "unit worst_slack_ps failing_endpoints total_negative_slack_ps endpoints flop_to_flop_slack_ps"
dict for {unit data} $units {
  puts [format "%s %.1f %d %.1f %d %s" $unit [dict get $data worst] [dict get $data failing] \
    [dict get $data total] [dict get $data endpoints] [dict get $data flops]]
}
dict for {unit data} $units {
  set rank 0
  foreach endpoint [dict get $data paths] {
    incr rank
    puts "== path $unit $rank"
    report_checks -path_delay max -to $endpoint -format full -fields {fanout} -digits 1
  }
}
puts "== end"
