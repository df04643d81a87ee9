# Phase clock balance after clock-tree synthesis
#
# CTS builds the tree of each phase clock on its own, and a phase tree of a
# few dozen sinks has far less insertion delay than the tree of clk, so every
# phase would sample early by the difference. A chain of buffers at each
# phase pin adds that difference, as measured at the channels' sampling
# flops, one buffer at a time until the next one would overshoot.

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
}
