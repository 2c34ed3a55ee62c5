# Buffering of one part netlist of a split synthesis, run by make synth under openroad
#
# The parts below this one stand in as empty macros, so that the part can be
# linked and written back with their instances in place. Every part gets a
# buffer on each port, so that a net between two parts drives one buffer per
# part after linking, and the nets inside are gain buffered as in a one-unit run.
set dir $::env(SYNTH_OUT)
set part [lindex $::env(SYNTH_PART) 0]

source syn/libs.tcl
foreach lib [concat $std_libs $macro_libs] {
  read_liberty $lib
}
foreach lef $lefs {
  read_lef $lef
}

proc read_text {name} {
  set handle [open $name]
  set text [read $handle]
  close $handle
  return $text
}

proc write_text {name text} {
  set handle [open $name w]
  puts -nonewline $handle $text
  close $handle
}

# Part names carry $, dots and brackets, which LEF and the ODB names do not
# take, so every part module is renamed to synth_part_<line> while openroad
# holds it and renamed back in the written netlist
set names [lsearch -all -inline -not -exact [split [read_text $::env(SYNTH_PARTS)] "\n"] ""]
set netlist [read_text $dir/netlist.v]
set to_alias {}
set from_alias {}
set children {}
set line 0
foreach name $names {
  incr line
  set escaped [expr {[regexp {^[A-Za-z_][A-Za-z0-9_]*$} $name] ? "$name" : "\\$name"}]
  set alias synth_part_$line
  dict set from_alias "$alias " "$escaped "
  if {$name eq $part} {
    set own $alias
    lappend to_alias "module $escaped" "module $alias"
  } elseif {[string first "\n  $escaped " $netlist] >= 0} {
    lappend to_alias "\n  $escaped " "\n  $alias "
    lappend children $line $alias
  }
}
if {![info exists own]} {
  puts "buffer: part $part not in $::env(SYNTH_PARTS)"
  exit 1
}
set netlist [string map $to_alias $netlist]

# Empty macros with the ports of the parts below, taken from the port
# declarations at the head of their own netlists
set lef "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;\n"
foreach {line alias} $children {
  set ports {}
  set handle [open [file join [file dirname $dir] $line netlist.v]]
  while {[gets $handle text] >= 0} {
    if {[string match "module *" $text]} {
      continue
    } elseif {[regexp {^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);} $text -> direction high low port]} {
      if {$high eq ""} {
        lappend ports $direction $port
      } else {
        for {set bit [expr {min($low, $high)}]} {$bit <= max($low, $high)} {incr bit} {
          lappend ports $direction "$port\[$bit\]"
        }
      }
    } elseif {[regexp {^\s*(assign|\S+\s+\S+\s*\()} $text]} {
      break
    }
  }
  close $handle
  if {![llength $ports]} {
    puts "buffer: no ports found for part $line"
    exit 1
  }
  append lef "MACRO $alias\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE 10 BY 10 ;\n"
  foreach {direction port} $ports {
    append lef "  PIN $port\n    DIRECTION [string toupper $direction] ;\n    USE SIGNAL ;\n" \
      "    PORT\n      LAYER M1 ;\n        RECT 0 0 0.018 0.018 ;\n    END\n  END $port\n"
  }
  append lef "END $alias\n"
}
append lef "END LIBRARY\n"
write_text $dir/below.lef $lef
write_text $dir/renamed.v $netlist
unset netlist
if {[llength $children]} {
  read_lef $dir/below.lef
}
read_verilog $dir/renamed.v
link_design $own
read_sdc syn/pnr/constraint.sdc

set_dont_use $dont_use_cells
set below_buffer BUFx2_ASAP7_75t_R
set below_loads 4

# ABC buffers long nets as chains, so its buffers are replaced by trees
set before [llength [get_cells *]]
remove_buffers

# A net that a part below drives has no driver here, so repair_design would
# leave it alone. One with more than a few loads gets a buffer at the pin
# of the part below to repair from.
set below_count 0
foreach instance [get_cells *] {
  if {![string match synth_part_* [get_property $instance ref_name]]} {
    continue
  }
  foreach pin [get_pins -of_objects $instance] {
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq "" || [llength [get_pins -quiet -of_objects $net]] <= $below_loads + 1} {
      continue
    }
    incr below_count
    set buffer_net [make_net below_net_$below_count]
    disconnect_pin $net $pin
    connect_pin $buffer_net $pin
    make_instance below_buffer_$below_count $below_buffer
    connect_pin $buffer_net below_buffer_$below_count/A
    connect_pin $net below_buffer_$below_count/Y
  }
}
puts "buffer: $below_count nets driven from a part below buffered"

buffer_ports -inputs -outputs
repair_design -pre_placement
puts "buffer: $part cells $before before, [llength [get_cells *]] after"
report_worst_slack -max -digits 1

write_verilog $dir/buffered.raw.v
write_text $dir/buffered.v [string map $from_alias [read_text $dir/buffered.raw.v]]
file delete $dir/buffered.raw.v $dir/renamed.v
puts "buffer: done"
