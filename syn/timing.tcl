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
# A signal net with more than one pin and no wire is unrouted. Cells are the
# logic cells and macros, without fill and tap cells.
if {$routed} {
  set block [ord::get_db_block]
  set routed_nets 0
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] ne "SIGNAL"} {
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
