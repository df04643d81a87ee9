# Phase clock balance after clock-tree synthesis
#
# CTS builds the tree of each phase clock on its own, and a phase tree of a
# few dozen sinks has far less insertion delay than the tree of clk, so every
# phase would sample early by the difference. A chain of buffers at each
# phase pin adds that difference, as measured at the channels' sampling
# flops, one buffer at a time until the next one would overshoot.
#
# The platform's wire resistance for placement estimates is several times
# that of the kit's extraction rules. The long wires of the clk tree took
# about 0.35 ns more in that estimate than after routing, while the short
# chains took the same, so every phase sampled late by that much. We
# therefore time the balance with the extraction rules' resistance on clock
# wires, and put the platform's value back afterwards.

# Resistance of Metal3 in the extraction rules, the first figure of its
# RESOVER table, in kOhm per um like set_wire_rc. Clock nets are routed on
# Metal2 and Metal3, which have the same resistance there.
proc nbk_rules_clock_resistance {} {
  if {![info exists ::env(RCX_RULES)] || ![file readable $::env(RCX_RULES)]} {
    error "phase balance: no extraction rules (RCX_RULES)"
  }
  set file [open $::env(RCX_RULES)]
  set lines [split [read $file] "\n"]
  close $file
  set start [lsearch -exact $lines "Metal 3 RESOVER 0"]
  if {$start < 0} {
    error "phase balance: no Metal3 resistance in $::env(RCX_RULES)"
  }
  set resistance [lindex [lindex $lines [expr {$start + 2}]] 3]
  if {![string is double -strict $resistance] || $resistance <= 0.0} {
    error "phase balance: Metal3 resistance '$resistance' in $::env(RCX_RULES)"
  }
  return $resistance
}

proc nbk_phase_sampling_pins {phase} {
  if {$phase == 0} {
    set pattern {*disc_sync_2ff.sync_meta_reg*}
  } else {
    set pattern "*g_phase\\\[[expr {$phase - 1}]\\\].phase_sync_2ff.sync_meta_reg*"
  }
  set pins {}
  foreach cell [get_cells -hierarchical *sync_meta_reg*] {
    if {[string match $pattern [get_full_name $cell]]} {
      foreach pin [get_pins -of_objects $cell] {
        if {[get_property $pin is_clock]} {
          lappend pins $pin
        }
      }
    }
  }
  return $pins
}

# Mean clock arrival at a phase's sampling flops, less the ideal edge
proc nbk_phase_latency {phase} {
  set period [get_property [get_clocks clk] period]
  set pins [nbk_phase_sampling_pins $phase]
  if {[llength $pins] == 0} {
    error "phase balance: no sampling flop found for phase $phase"
  }
  set sum 0.0
  foreach pin $pins {
    set sum [expr {$sum + [get_property $pin arrival_max_rise] - $phase * $period / 4.0}]
  }
  return [expr {$sum / [llength $pins]}]
}

set nbk_phase_ports [get_ports -quiet {clk_phase[*]}]
if {[llength $nbk_phase_ports] > 0} {
  set nbk_block [ord::get_db_block]

  # Clock wire RC in set_wire_rc units, so that it can be put back
  set scene [sta::cmd_scene]
  set per_um [sta::distance_sta_ui 1.0]
  set platform_resistance [expr {[sta::resistance_sta_ui [est::wire_clk_resistance $scene]] / $per_um}]
  set platform_capacitance [expr {[sta::capacitance_sta_ui [est::wire_clk_capacitance $scene]] / $per_um}]
  set rules_resistance [nbk_rules_clock_resistance]
  puts "phase balance: clock wire resistance [format %.3g $rules_resistance] from the extraction rules,\
    [format %.3g $platform_resistance] in the platform"
  set_wire_rc -clock -resistance $rules_resistance -capacitance $platform_capacitance

  estimate_parasitics -placement
  set target [nbk_phase_latency 0]
  puts "phase balance: clk arrives at the phase 0 sampling flops after [format %.3f $target] ns"

  for {set phase 1} {$phase <= 3} {incr phase} {
    set port_name "clk_phase\[[expr {$phase - 1}]\]"
    set bterm [$nbk_block findBTerm $port_name]
    set box [$bterm getBBox]
    set location [list [ord::dbu_to_microns [$box xMin]] [ord::dbu_to_microns [$box yMin]]]
    set latency [nbk_phase_latency $phase]
    set added 0
    while {$added < 60} {
      set before $latency
      set net [get_nets [[$bterm getNet] getName]]
      insert_buffer -buffer_cell sg13g2_buf_4 -net $net -location $location \
        -buffer_name "phase${phase}_delay_$added"
      estimate_parasitics -placement
      set latency [nbk_phase_latency $phase]
      set step [expr {$latency - $before}]
      incr added
      if {$step <= 0.0} {
        error "phase balance: a buffer on $port_name did not add delay"
      }
      if {$target - $latency < $step / 2.0} {
        break
      }
    }
    puts "phase balance: phase $phase [format %.3f $latency] ns after $added buffers"
  }

  detailed_placement
  estimate_parasitics -placement
  for {set phase 0} {$phase <= 3} {incr phase} {
    puts "phase balance: phase $phase mean latency [format %.3f [nbk_phase_latency $phase]] ns"
  }

  set_wire_rc -clock -resistance $platform_resistance -capacitance $platform_capacitance
  estimate_parasitics -placement
}
