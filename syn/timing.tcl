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
  read_spef $::env(TIMING_SPEF)
} else {
  foreach lef $::env(TIMING_LEFS) {
    read_lef $lef
  }
  read_verilog $::env(TIMING_NETLIST)
  link_design nbk_chip
  read_sdc $::env(TIMING_SDC)

  # Synthesis leaves nets with over a thousand loads, the reset among them,
  # which would swamp every other path. They are buffered here as the flow
  # does after placement, with no wire load.
  set_max_fanout 16 [current_design]
  repair_design
}

set corner $::env(TIMING_CORNER)
set out [open $::env(TIMING_OUT) w]

# Routing
# A signal net with more than one pin and no wire is unrouted.
if {$routed} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ne "SIGNAL"} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $out "$corner unrouted_nets $unrouted"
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
close $out

# Full reports of the worst setup and hold paths
report_checks -path_delay max -fields {slew capacitance fanout} -digits 3 \
  > $::env(TIMING_OUT).max_path
report_checks -path_delay min -digits 3 > $::env(TIMING_OUT).min_path
