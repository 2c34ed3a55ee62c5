# Setup timing of the synthesized netlist at the ASAP7 slow corner, run by make synth
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set mode [expr {[info exists ::env(SYNTH_STA_MODE)] ? $::env(SYNTH_STA_MODE) : "paths"}]
set paths_per_unit 4
set cross_paths 12
set through_paths 2000

source syn/libs.tcl
foreach lib [concat $std_libs $macro_libs] {
  read_liberty $lib
}

# Under openroad the netlist is first buffered and sized without placement,
# which plain OpenSTA cannot do
set repair [expr {[llength [info commands repair_design]] > 0}]
if {$repair} {
  foreach lef $lefs {
    read_lef $lef
  }
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/pnr/constraint.sdc

# Unit of a pin: the instance below the top that holds it, the top itself for
# its own cells, or port for a port of the top
proc unit_of {name} {
  global top
  set parts [split $name /]
  if {[llength $parts] == 1} {
    return port
  }
  return [expr {[llength $parts] > 2 ? [lindex $parts 0] : $top}]
}

proc bus_of {name} {
  regsub -all {\[[0-9]+\]} $name {} bus
  return $bus
}

# Data pins of a path from its startpoint to its endpoint, without the clock
# network in front of a flop
proc data_pins {path_end} {
  set pins [[$path_end path] pins]
  set start [get_full_name [get_property $path_end startpoint]]
  if {[get_full_name [lindex $pins end]] ne [get_full_name [get_property $path_end endpoint]]} {
    set pins [lreverse $pins]
  }
  set first [lsearch -exact [lmap pin $pins {get_full_name $pin}] $start]
  return [lrange $pins [expr {$first < 0 ? 0 : $first}] end]
}

# Units that a path enters and leaves again, in order
proc units_passed {path_end} {
  global top
  set segments {}
  foreach pin [data_pins $path_end] {
    set unit [unit_of [get_full_name $pin]]
    if {$unit ne [lindex $segments end]} {
      lappend segments $unit
    }
  }
  set passed {}
  foreach unit [lrange $segments 1 end-1] {
    if {$unit ne $top && $unit ne "port"} {
      lappend passed $unit
    }
  }
  return $passed
}

proc path_line {path_end} {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set passed [units_passed $path_end]
  return [format "%.1f %s %s %s %s %s" [get_property $path_end slack] [unit_of $start] \
    [unit_of $end] [expr {[llength $passed] ? [join $passed ,] : "-"}] $start $end]
}

# Count a path under its pair of boundary buses, which keeps the slack of the
# first path found, and keep it as a chain if it passes more than one unit
proc count_path {pairs_name key path_end} {
  upvar 1 $pairs_name pairs chains chains
  if {[dict exists $pairs $key]} {
    lassign [dict get $pairs $key] paths slack
  } else {
    set paths 0
    set slack [get_property $path_end slack]
  }
  dict set pairs $key [list [expr {$paths + 1}] $slack]
  if {[llength [units_passed $path_end]] > 1} {
    lappend chains [path_line $path_end]
  }
}

# Combinational paths from the inputs to the outputs of each unit, and their
# chains through several units, under plain sta, which keeps the hierarchy
if {$mode eq "ports"} {
  # Units below the top, with their data inputs and outputs
  set instances {}
  foreach cell [get_cells *] {
    if {[get_property $cell is_hierarchical]} {
      lappend instances [get_full_name $cell]
    }
  }
  puts "== ports $top"
  puts "unit from_bus to_bus paths unbuffered_slack_ps"
  set chains {}
  foreach instance [lsort $instances] {
    set inputs {}
    set outputs {}
    foreach pin [get_pins $instance/*] {
      set name [get_full_name $pin]
      if {[string match */clk_i $name] || [string match */rst_ni $name]} {
        continue
      }
      if {[get_property $pin direction] eq "input"} {
        lappend inputs $pin
      } else {
        lappend outputs $pin
      }
    }
    set pairs {}
    foreach path_end [find_timing_paths -path_delay max -through $inputs -through $outputs \
      -group_path_count $through_paths -endpoint_path_count 1 -unique_paths_to_endpoint \
      -sort_by_slack] {
      # Boundary nets where the path first enters and last leaves the unit
      set from ""
      set to ""
      set previous ""
      foreach pin [data_pins $path_end] {
        set here [expr {[unit_of [get_full_name $pin]] eq $instance}]
        set inside [expr {$previous ne "" && [unit_of [get_full_name $previous]] eq $instance}]
        if {$here && !$inside && $from eq ""} {
          set from [bus_of [get_full_name [get_nets -of_objects $pin]]]
        }
        if {!$here && $inside} {
          set to [bus_of [get_full_name [get_nets -of_objects $previous]]]
        }
        set previous $pin
      }
      count_path pairs "$from $to" $path_end
    }
    dict for {key data} $pairs {
      puts [format "%s %s %d %.1f" $instance $key {*}$data]
    }
  }
  # The top's own ports
  set pairs {}
  set inputs [lsearch -all -inline -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
  foreach path_end [find_timing_paths -path_delay max -from $inputs -to [all_outputs] \
    -group_path_count $through_paths -endpoint_path_count 1 -unique_paths_to_endpoint] {
    count_path pairs "[bus_of [get_full_name [get_property $path_end startpoint]]] \
      [bus_of [get_full_name [get_property $path_end endpoint]]]" $path_end
  }
  dict for {key data} $pairs {
    puts [format "%s %s %d %.1f" $top $key {*}$data]
  }
  puts "== chains $top"
  puts "slack_ps start_unit end_unit units_passed startpoint endpoint"
  foreach line $chains {
    puts $line
  }
  puts "== end"
  exit 0
}

# ABC buffers long nets as chains, so its buffers are replaced by trees
if {$repair} {
  remove_buffers
  repair_design -pre_placement
}

# Worst path to every endpoint, filed under the unit that holds the endpoint
# (the top itself for its own flops and output ports)
set ends [find_timing_paths -path_delay max -group_path_count 100000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
set units {}
set crossing {}
set crossing_buses {}
foreach path_end $ends {
  set endpoint [get_property $path_end endpoint]
  set pin [get_full_name $endpoint]
  set unit [unit_of $pin]
  if {$unit eq "port"} {
    set unit $top
  }
  set start_unit [unit_of [get_full_name [get_property $path_end startpoint]]]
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
    set bus [bus_of $pin]
    if {[llength $paths] < $paths_per_unit && [lsearch -exact $buses $bus] < 0} {
      lappend buses $bus
      lappend paths [list [get_property $path_end startpoint] $endpoint [path_line $path_end]]
    }
  }

  # Worst paths between two units, one per bus
  set end_unit [unit_of $pin]
  if {$start_unit ne $end_unit && $start_unit ne "port" && $end_unit ne "port"
      && [llength $crossing] < $cross_paths && [lsearch -exact $crossing_buses [bus_of $pin]] < 0} {
    lappend crossing_buses [bus_of $pin]
    lappend crossing [path_line $path_end]
  }
}

# Worst flop to flop path, free of the port budgets
set ends [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 100000000 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -sort_by_slack]
foreach path_end $ends {
  set unit [unit_of [get_full_name [get_property $path_end endpoint]]]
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
puts "== crossing $top"
puts "slack_ps start_unit end_unit units_passed startpoint endpoint"
foreach line $crossing {
  puts $line
}
dict for {unit data} $units {
  set rank 0
  foreach entry [dict get $data paths] {
    incr rank
    puts "== path $unit $rank [lindex $entry 2]"
    report_checks -path_delay max -from [lindex $entry 0] -to [lindex $entry 1] -format full \
      -fields {fanout} -digits 1
  }
}
puts "== end"
