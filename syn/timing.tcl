# Timing at one corner in OpenROAD, set up by syn/syn.mk: the synthesized
# netlist, or the routed database with its parasitics

foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}

set routed [info exists ::env(TIMING_DB)]
if {$routed} {
  read_db $::env(TIMING_DB)
  read_sdc $::env(TIMING_SDC)
  set_propagated_clock [all_clocks]
  source [file join [file dirname [info script]] spef_names.tcl]
  nbk_escape_instance_brackets
  read_spef $::env(TIMING_SPEF)
} else {
  foreach lef $::env(TIMING_LEFS) {
    read_lef $lef
  }
  read_verilog $::env(TIMING_NETLIST)
  link_design nbk_chip
  read_sdc $::env(TIMING_SDC)

  # Synthesis maps without buffers and leaves nets with thousands of loads,
  # the reset among them. Plain repair_design buffers by location and does
  # little before placement, so its gain-based pre-placement mode is used.
  # Wires are estimated by the library's wire-load model only.
  set_max_fanout 16 [current_design]
  repair_design -pre_placement
}

set corner $::env(TIMING_CORNER)
set out [open $::env(TIMING_OUT) w]

# Routing and size
# A signal or clock net with more than one pin and no wire is unrouted.
# Cells are the logic cells and macros, without fill and tap cells.
if {$routed} {
  set block [ord::get_db_block]
  set routed_nets 0
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
      if {[$net getWire] eq "NULL"} {
        incr unrouted
      } else {
        incr routed_nets
      }
    }
  }
  set cells 0
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getType] in {CORE BLOCK}} {
      incr cells
    }
  }
  set micron [expr {double([$block getDbUnitsPerMicron])}]
  set die [$block getDieArea]
  set core [$block getCoreArea]
  puts $out "$corner routed_nets $routed_nets"
  puts $out "$corner unrouted_nets $unrouted"
  puts $out "$corner cells $cells"
  foreach {name rect} [list die $die core $core] {
    puts $out "$corner ${name}_width_um [format %.2f [expr {[$rect dx] / $micron}]]"
    puts $out "$corner ${name}_height_um [format %.2f [expr {[$rect dy] / $micron}]]"
  }
}

# Parasitics
# read_spef only warns about a net it cannot find, which is then timed
# without its wire. CTS leaves dummy loads that drive nothing, so only a
# driver with a load counts here.
if {$routed} {
  set annotation [sta::with_output_to_variable report {
    report_parasitic_annotation -report_unannotated
  }]
  if {![regexp {Found [0-9]+ unannotated drivers} $report]} {
    error "report_parasitic_annotation gave no count: $annotation $report"
  }
  set unannotated 0
  foreach line [split $report "\n"] {
    if {![regexp {^\s+(\S+)\s*$} $line -> driver]} {
      continue
    }
    set bterm [$block findBTerm $driver]
    if {$bterm ne "NULL"} {
      # An input port, whose net may have no load at all
      set loads 0
      set db_net [$bterm getNet]
      if {$db_net ne "NULL"} {
        foreach iterm [$db_net getITerms] {
          if {[$iterm getIoType] eq "INPUT"} {
            incr loads
          }
        }
        foreach other [$db_net getBTerms] {
          if {[$other getIoType] eq "OUTPUT"} {
            incr loads
          }
        }
      }
    } else {
      set net [get_nets -quiet -of_objects [get_pins -quiet $driver]]
      set loads 1
      if {[llength $net] == 1} {
        set loads [expr {[llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
          + [llength [get_ports -quiet -of_objects $net -filter "direction == output"]]}]
      }
    }
    if {$loads > 0} {
      puts "no parasitics on the net of $driver"
      incr unannotated
    }
  }
  puts $out "$corner nets_without_parasitics $unannotated"
}

# Port delays
# check_setup is content with any delay on a port, so every input but a
# clock and every output must have its own min and max delay, rising and
# falling, among the delays that write_sdc gives back. A delay given
# without -min or -max counts as both.
write_sdc -no_timestamp $::env(TIMING_OUT).sdc
set file [open $::env(TIMING_OUT).sdc]
set port_delays [dict create]
foreach line [split [read $file] "\n"] {
  if {![regexp {^set_(input|output)_delay \S+ -clock .*\[get_ports \{?([^\{\}]+)\}?\]$} $line \
      -> direction port]} {
    continue
  }
  set edges {rise fall}
  regexp { -(rise|fall) } $line -> edges
  set limits {min max}
  regexp { -(min|max) } $line -> limits
  foreach edge $edges {
    foreach limit $limits {
      dict set port_delays $direction $port $limit $edge 1
    }
  }
}
close $file
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach limit {min max} {
    set missing 0
    foreach port $ports {
      set name [get_name $port]
      if {![dict exists $port_delays $direction $name $limit rise]
          || ![dict exists $port_delays $direction $name $limit fall]} {
        puts "no $limit $direction delay on $name"
        incr missing
      }
    }
    puts $out "$corner ${direction}s_without_${limit}_delay $missing"
  }
}

# Clocks and endpoints
proc setup_problems {flag} {
  set clean [sta::with_output_to_variable text [list check_setup -verbose $flag]]
  puts -nonewline $text
  if {$clean eq "1"} {
    return 0
  }
  if {$clean ne "0" || ![regexp {There (is|are) ([0-9]+) } $text -> verb count]} {
    error "check_setup $flag gave no count: $clean $text"
  }
  return $count
}
puts $out "$corner unclocked_registers [setup_problems -no_clock]"
puts $out "$corner unconstrained_endpoints [setup_problems -unconstrained_endpoints]"

# Bound on disc
# The constraints find the phase sampling flops by instance name and drop
# the bound when none match, so every flop data pin that disc reaches, found
# here through the netlist, must end a max-delay path from disc.
set disc {}
foreach port [get_ports -quiet disc*] {
  if {[regexp {^disc(\[[0-9]+\])?$} [get_name $port]]} {
    lappend disc $port
  }
}
set data_pins [dict create]
foreach pin [all_registers -data_pins] {
  dict set data_pins [get_full_name $pin] 1
}
set registers [dict create]
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
set reached [dict create]
set visited [dict create]
set nets {}
foreach port $disc {
  set bterm [[ord::get_db_block] findBTerm [get_name $port]]
  set net [get_nets [[$bterm getNet] getName]]
  dict set visited [get_full_name $net] 1
  lappend nets $net
}
while {[llength $nets] > 0} {
  set net [lindex $nets end]
  set nets [lreplace $nets end end]
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
    set cell [get_cells -of_objects $pin]
    if {[dict exists $data_pins [get_full_name $pin]]} {
      dict set reached [get_full_name $pin] 1
    }
    if {[dict exists $registers [get_full_name $cell]]} {
      continue
    }
    foreach output [get_pins -quiet -of_objects $cell -filter "direction == output"] {
      set next [get_nets -quiet -of_objects $output]
      if {[llength $next] == 1 && ![dict exists $visited [get_full_name $next]]} {
        dict set visited [get_full_name $next] 1
        lappend nets $next
      }
    }
  }
}
set bounded 0
if {[dict size $reached] > 0} {
  foreach path_end [find_timing_paths -from $disc -path_delay max -group_path_count 1000000 \
      -endpoint_path_count 1] {
    set end [get_full_name [get_property $path_end endpoint]]
    if {[dict exists $reached $end] && [$path_end is_path_delay]} {
      incr bounded
      dict unset reached $end
    }
  }
}
foreach end [dict keys $reached] {
  puts "no max delay from disc to $end"
}
puts $out "$corner disc_flops_bounded $bounded"
puts $out "$corner disc_flops_unbounded [dict size $reached]"

# Worst slacks
puts $out "$corner setup_slack [format %.3f [worst_slack -max]]"
puts $out "$corner hold_slack [format %.3f [worst_slack -min]]"
puts $out "$corner setup_tns [format %.3f [total_negative_slack -max]]"
puts $out "$corner hold_tns [format %.3f [total_negative_slack -min]]"

# Worst paths
foreach delay {max min} {
  set paths [find_timing_paths -path_delay $delay -group_path_count 5 -endpoint_path_count 1 \
    -sort_by_slack]
  foreach path_end [lrange $paths 0 4] {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set slack [format %.3f [get_property $path_end slack]]
    puts $out "$corner $delay path $slack $start -> $end"
  }
}

# Worst setup slack per unit, from every flop and macro data pin and every
# output. A unit is the first level of the endpoint's name with instance
# indices folded, so the 64 channels count as one.
set unit_slack [dict create]
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack eq "INF"} {
    continue
  }
  set name [get_full_name $pin]
  regsub {/[^/]*$} $name {} instance
  if {[string first / $instance] < 0} {
    set unit top
  } else {
    regsub {/.*} $instance {} unit
    regsub -all {\[[0-9]+\]} $unit {[*]} unit
  }
  if {![dict exists $unit_slack $unit] || $slack < [dict get $unit_slack $unit]} {
    dict set unit_slack $unit $slack
  }
}
foreach unit [lsort [dict keys $unit_slack]] {
  puts $out "$corner unit_setup_slack $unit [format %.3f [dict get $unit_slack $unit]]"
}

# Full reports of the worst setup and hold paths
report_checks -path_delay max -fields {slew capacitance fanout} -digits 3 \
  > $::env(TIMING_OUT).max_path
report_checks -path_delay min -digits 3 > $::env(TIMING_OUT).min_path

# Hold repair
# Hold is timed here on an ideal clock. The flow inserts delay cells for hold
# after clock tree synthesis, so we run that repair last to show that what
# fails can be fixed that way. The figures above stay the unrepaired ones.
if {!$routed} {
  set before [llength [get_cells *]]
  repair_timing -hold
  puts $out "$corner hold_cells_added [expr {[llength [get_cells *]] - $before}]"
  puts $out "$corner hold_slack_repaired [format %.3f [worst_slack -min]]"
  puts $out "$corner setup_slack_after_hold_repair [format %.3f [worst_slack -max]]"
}
close $out
