# Timing constraints of nbk_chip and of its units, a 64 MHz core clock and
# its three phases

set clk_period 15.625

create_clock -name clk -period $clk_period [get_ports clk]

# Phase clocks
# clk_phase[p-1] is clk delayed by p quarters of a period, from a DLL locked
# to clk, so each phase is a clock of the same period whose rising edge
# comes p x 3.906 ns after that of clk. Only rising edges are used, and the
# falling edge is put half a period later. The crossings from the phase flops
# into clk are timed against these clocks and never cut. A unit laid out
# alone without these pins has clk alone.
for {set phase 1} {$phase <= 3} {incr phase} {
  set port [get_ports -quiet "clk_phase\[[expr {$phase - 1}]\]"]
  if {[llength $port] > 0} {
    set rise [expr {$phase * $clk_period / 4.0}]
    create_clock -name clk_phase$phase -period $clk_period \
      -waveform [list $rise [expr {$rise + $clk_period / 2.0}]] $port
  }
}

set_clock_uncertainty -setup 0.25 [all_clocks]
set_clock_uncertainty -hold 0.05 [all_clocks]

# Chip pins
# Inputs arrive between 0.5 ns and 3.0 ns after the clock edge. Outputs must
# settle 3.0 ns before the next edge and may change right after this one.
# A unit laid out alone keeps this budget on the ports that are chip pins.
set input_max 3.0
set input_min 0.5
set output_max 3.0
set output_min 0.0

if {[current_design] eq "nbk_chip"} {
  set pins [all_inputs -no_clocks]
  set outputs [all_outputs]
} else {
  set pins [get_ports -quiet {disc adc_done adc_code link_rx rst_n}]
  set outputs [get_ports -quiet {adc_start link_tx fe_*}]
}
if {[llength $pins] > 0} {
  set_input_delay -max $input_max -clock clk $pins
  set_input_delay -min $input_min -clock clk $pins
}
if {[llength $outputs] > 0} {
  set_output_delay -max $output_max -clock clk $outputs
  set_output_delay -min $output_min -clock clk $outputs
}

# Unit ports
# A unit laid out alone sees its neighbours only through these delays. A
# signal between units settles at the time of its depth, the number of units
# it has passed through logic since it left a flop. The driving unit must
# deliver it by then and the receiving unit has the rest of the period, so a
# path across any number of units adds up to one period at most. Depth 0 is
# a flop output. A gate of top-level glue counts as one more unit, so the
# port resets and port_up, which pass one gate after their flops, settle at
# depth 1. The table lists the unit outputs not driven from a
# flop and the inputs they feed, and make unit-ports checks it against the
# RTL. Every other unit port has depth 0. An output whose receivers end in
# flops may be given a later depth than its logic has, at both ends, because
# no later path starts from it. The merge's s_head_ready is given depth 2 this
# way, which leaves its release compares the time they need. The settle times follow the
# longest segments seen in layout: about 5 ns in the router from chip_id
# through the flush and report CRCs to m_tx_data (depth 0 to 1, before the
# router took chip_id through a flop), 1.8 ns in the link transmitter from
# s_probe_valid to s_pkt_ready (1 to 2), 0.6 ns in the router from
# m_tx_ready to m_tx_valid (2 to 3) and 2.9 ns in the link transmitter from
# s_pkt_valid to its shift register (3 to a flop). Either end of a port holds
# its value until 0.5 ns after the edge.
set settle {3.0 8.5 11.0 12.0}
set hold_time 0.5

set logic_ports {
  nbk_channel_array {
    input 2 {m_head_ready}
  }
  nbk_config {
    output 1 {m_reply_hold_mark m_reply_payload m_reply_port m_reply_port_valid m_reply_valid s_cmd_ready}
    input 1 {cmdq_level fifo_level hop_kill_event m_reply_ready port_drift prbs_error_event
      trig_missed_event}
    input 2 {xoff_wait}
  }
  nbk_error_collect {
    input 1 {hop_kill_event prbs_error_event trig_missed_event}
  }
  nbk_hit_buffer {
    output 1 {level m_rec_data m_rec_lost m_rec_lost_delta}
    input 1 {m_rec_ready}
  }
  nbk_link_rx {
    output 1 {prbs_error_event}
    input 1 {rst}
  }
  nbk_link_tx {
    output 2 {s_pkt_ready s_probe_all_ready s_probe_ready s_reply_ready s_sync_ready s_trig_ready
      xoff_wait}
    input 1 {rst s_pkt_data s_pkt_kind s_pkt_pending s_probe_valid s_reply_arrival}
    input 3 {s_pkt_valid}
  }
  nbk_matcher {
    output 1 {m_evt_body m_evt_fine m_evt_kind m_evt_q s_rec_ready trig_missed_event}
    input 1 {m_evt_ready s_rec_data s_rec_lost s_rec_lost_delta}
  }
  nbk_merge {
    output 2 {s_head_ready}
    input 1 {s_tmark_valid}
  }
  nbk_packet_builder {
    output 1 {m_pkt_hold_mark m_pkt_port_valid s_evt_ready s_reply_ready}
    output 2 {m_pkt_data m_pkt_kind m_pkt_valid}
    input 1 {reference_cut s_evt_body s_evt_fine s_evt_kind s_evt_q s_reply_hold_mark s_reply_payload
      s_reply_port s_reply_port_valid s_reply_valid}
  }
  nbk_router {
    output 1 {cmdq_level fifo_level hop_kill_event m_tx_data m_tx_kind m_tx_pending}
    output 3 {m_tx_valid}
    input 1 {m_cmd_ready s_local_hold_mark s_local_port_valid}
    input 2 {m_tx_ready s_local_data s_local_kind s_local_valid}
  }
  nbk_timing {
    output 1 {drift_status m_probe_valid m_reply_arrival m_tmark_valid}
    input 1 {port_up}
    input 2 {m_probe_all_ready m_probe_ready m_reply_ready m_sync_ready m_trig_req_ready}
  }
}

if {[current_design] ne "nbk_chip"} {
  set chip_pins {}
  foreach port [concat $pins $outputs] {
    lappend chip_pins [get_name $port]
  }
  set unit_inputs {}
  foreach port [all_inputs -no_clocks] {
    if {[lsearch -exact $chip_pins [get_name $port]] < 0} {
      lappend unit_inputs $port
    }
  }
  set unit_outputs {}
  foreach port [all_outputs] {
    if {[lsearch -exact $chip_pins [get_name $port]] < 0} {
      lappend unit_outputs $port
    }
  }
  if {[llength $unit_inputs] > 0} {
    set_input_delay -max [lindex $settle 0] -clock clk $unit_inputs
    set_input_delay -min $hold_time -clock clk $unit_inputs
  }
  if {[llength $unit_outputs] > 0} {
    set_output_delay -max [expr {$clk_period - [lindex $settle 0]}] -clock clk $unit_outputs
    set_output_delay -min [expr {-$hold_time}] -clock clk $unit_outputs
  }

  if {[dict exists $logic_ports [current_design]]} {
    foreach {direction depth names} [dict get $logic_ports [current_design]] {
      set ports [get_ports $names]
      set time [lindex $settle $depth]
      if {$direction eq "input"} {
        set_input_delay -max $time -clock clk $ports
      } else {
        set_output_delay -max [expr {$clk_period - $time}] -clock clk $ports
      }
    }
  }
}

set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]

# Asynchronous inputs
# rst_n only reaches the reset synchronizer, which asserts at once and
# releases on the clock. disc and link_rx are sampled by two-flop
# synchronizers, disc on clk and on every phase clock. Paths from these pins
# to a first stage are never timed against a clock.
# A unit laid out alone may lack these pins.
set reset_pins [get_ports -quiet rst_n]
set async_pins [get_ports -quiet {disc link_rx}]
set first_stages {}
set sampling_flops {}
foreach cell [get_cells -quiet -hierarchical *sync_meta_reg*] {
  if {[string match *disc_sampler* [get_full_name $cell]]} {
    lappend sampling_flops $cell
  } else {
    lappend first_stages $cell
  }
}
if {[llength $reset_pins] > 0} {
  set_false_path -from $reset_pins
}
if {[llength $async_pins] > 0 && [llength $first_stages] > 0} {
  set_false_path -from $async_pins -to $first_stages
}

# Phase sampling flops
# The first stages on disc, four a channel, set the fine-time bin edges, and
# a bin edge is the clock arrival at the flop less the arrival of disc at its
# D pin. Instead of cutting these paths we bound them with a max delay that
# leaves clock latency out, so placement and repair keep disc short to all
# four. The bound counts from the clk edge that the input delay refers to,
# which leaves 0.6 ns for the wire, the input buffer and the setup time.
# Hold stays cut because disc has no relation to any clock.
set disc_sample_max 0.6
set disc_pins [get_ports -quiet disc]
if {[llength $disc_pins] > 0 && [llength $sampling_flops] > 0} {
  set_max_delay -ignore_clock_latency [expr {$input_max + $disc_sample_max}] \
    -from $disc_pins -to $sampling_flops
  set_false_path -hold -from $disc_pins -to $sampling_flops
}
