# Spread of each channel's four sampling instants at one corner

set budget_ps 390.0
set corner $::env(TIMING_CORNER)
set channels_expected $::env(SPREAD_CHANNELS)

# A missing figure or flop stops the run with status 1. A complete report
# that misses the budget exits with status 2 after it is written.
proc fail {message} {
  puts "phase_spread: FAILED, $message"
  exit 1
}

proc number {value what} {
  if {![regexp {^-?[0-9]+(\.[0-9]*)?([eE][-+]?[0-9]+)?$} $value]} {
    fail "$what is not a number ($value)"
  }
  return $value
}

if {![regexp {^[1-9][0-9]*$} $channels_expected]} {
  fail "SPREAD_CHANNELS is not a channel count ($channels_expected)"
}

foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}
read_db $::env(TIMING_DB)
read_sdc $::env(TIMING_SDC)
set_propagated_clock [all_clocks]

source [file join [file dirname [info script]] spef_names.tcl]
if {[catch nbk_escape_instance_brackets message]} {
  fail $message
}
read_spef $::env(TIMING_SPEF)

# Clocks
# Phase p is clocked by clk_phase<p>, whose rising edge is p x T/4 after clk.
# The written constraints round that edge to 0.1 ps, so we take each clock's
# own edge once it agrees with p x T/4 to within 1 ps.
set clock_names {clk clk_phase1 clk_phase2 clk_phase3}
set root_ports {clk {clk_phase[0]} {clk_phase[1]} {clk_phase[2]}}
set clk [get_clocks -quiet clk]
if {[llength $clk] != 1} {
  fail "the constraints have no clock clk"
}
set period [number [get_property $clk period] "the period of clk"]
set edges {}
for {set phase 0} {$phase < 4} {incr phase} {
  set name [lindex $clock_names $phase]
  set clock [get_clocks -quiet $name]
  if {[llength $clock] != 1} {
    fail "the constraints have no clock $name"
  }
  set clock_period [number [get_property $clock period] "the period of $name"]
  if {abs($clock_period - $period) > 0.0001} {
    fail "$name has a period of $clock_period ns against $period ns of clk"
  }
  set edge [number [sta::time_sta_ui [$clock time rise]] "the rising edge of $name"]
  set ideal [expr {$phase * $period / 4.0}]
  if {abs($edge - $ideal) > 0.001} {
    fail "$name rises at $edge ns, not at $ideal ns"
  }
  lappend edges $edge
}

# Channels of the layout
set disc_ports 0
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[regexp {^disc(\\?\[[0-9]+\\?\])?$} [$bterm getName]]} {
    incr disc_ports
  }
}
if {$disc_ports != $channels_expected} {
  fail "the layout has $disc_ports disc ports for $channels_expected channels"
}

# Sampling flops
# The first flop of each synchronizer, phase 0 in disc_sync_2ff and phase p
# in g_phase[p-1]
set flop_pattern {^g_channel\[([0-9]+)\][./]u_channel[./]disc_sampler[./](disc_sync_2ff|g_phase\[([0-9]+)\][./]phase_sync_2ff)[./]sync_meta_reg[^/]*/[^/]+$}
set flops [dict create]
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  if {![regexp $flop_pattern $name -> channel stage generate_index]} {
    continue
  }
  if {$stage eq "disc_sync_2ff"} {
    set phase 0
  } else {
    set phase [expr {$generate_index + 1}]
  }
  if {$phase > 3} {
    fail "$name is a fifth phase"
  }
  dict lappend flops $channel [list $phase $pin]
}
if {[dict size $flops] == 0} {
  fail "no sampling flop found"
}
foreach channel [dict keys $flops] {
  set entries [lsort -integer -index 0 [dict get $flops $channel]]
  set phases {}
  foreach entry $entries {
    lappend phases [lindex $entry 0]
  }
  if {$phases ne {0 1 2 3}} {
    fail "channel $channel has sampling flops of phases {$phases}, not one of each of four"
  }
  dict set flops $channel $entries
}
set channels [lsort -integer [dict keys $flops]]
set channels_wanted {}
for {set channel 0} {$channel < $channels_expected} {incr channel} {
  lappend channels_wanted $channel
}
if {$channels ne $channels_wanted} {
  fail "sampling flops found in channels {$channels}, expected 0 to [expr {$channels_expected - 1}]"
}

# Nets without parasitics
sta::with_output_to_variable annotation {
  report_parasitic_annotation -report_unannotated
}
set unannotated [dict create]
foreach line [split $annotation "\n"] {
  if {[regexp {^\s+(\S+)\s*$} $line -> driver]} {
    dict set unannotated $driver 1
  }
}
if {![regexp {Found ([0-9]+) unannotated drivers} $annotation]} {
  fail "report_parasitic_annotation gave no count"
}

# Drivers from an input pin back to its port, through buffers and
# inverters, and the number of inversions on the way
proc port_path {pin} {
  set drivers {}
  set inversions 0
  for {set level 0} {$level < 100} {incr level} {
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net] != 1} {
      fail "[get_full_name $pin] is on no net"
    }
    set ports [get_ports -quiet -of_objects $net -filter "direction == input"]
    set outputs [get_pins -quiet -of_objects $net -filter "direction == output"]
    if {[llength $ports] + [llength $outputs] != 1} {
      fail "net [get_full_name $net] has [expr {[llength $ports] + [llength $outputs]}] drivers"
    }
    if {[llength $ports] == 1} {
      set root [get_full_name $ports]
      return [list $root [linsert $drivers 0 $root] $inversions]
    }
    set drivers [linsert $drivers 0 [get_full_name $outputs]]
    set cell [get_cells -of_objects $outputs]
    set library_cell [get_property $cell liberty_cell]
    if {[get_property $library_cell is_inverter]} {
      incr inversions
    } elseif {![get_property $library_cell is_buffer]} {
      fail "[get_full_name $pin] is reached through [get_full_name $cell] ([get_name $library_cell]), neither a buffer nor an inverter"
    }
    set inputs [get_pins -quiet -of_objects $cell -filter "direction == input"]
    if {[llength $inputs] != 1} {
      fail "[get_full_name $pin] is reached through [get_full_name $cell], a cell with [llength $inputs] inputs"
    }
    set pin $inputs
  }
  fail "the path to [get_full_name $pin] is over 100 cells deep"
}

proc check_annotated {drivers what} {
  global unannotated
  foreach driver $drivers {
    if {[dict exists $unannotated $driver]} {
      fail "the $what net driven by $driver has no parasitics"
    }
  }
}

# Arrivals
# The clock figure is the rising edge's arrival at the clock pin less the
# ideal edge, which holds the source latency and the propagated tree. The
# data figure is the delay of a rising disc from its port to the D pin, so
# the input delay, which differs between early and late, drops out. The
# sampling instant, the bin edge, is the clock figure less the data figure.
set kinds {sampling clock data}
set rows [dict create]
set worst [dict create]
foreach kind $kinds {
  dict set worst $kind [list -1.0 ""]
}
foreach channel $channels {
  set values [dict create sampling {} clock {} data {}]
  # A layout of one channel may name its port disc without an index
  if {$disc_ports == 1} {
    set disc_names [list disc "disc\[$channel\]"]
  } else {
    set disc_names [list "disc\[$channel\]"]
  }
  for {set phase 0} {$phase < 4} {incr phase} {
    set pin [lindex [dict get $flops $channel] $phase 1]
    set name [get_full_name $pin]
    set wanted [lindex $clock_names $phase]
    set clocks {}
    foreach clock [get_property $pin clocks] {
      lappend clocks [get_name $clock]
    }
    if {$clocks ne [list $wanted]} {
      fail "$name is clocked by {$clocks}, not by $wanted"
    }

    # Clock
    lassign [port_path $pin] root drivers
    if {$root ne [lindex $root_ports $phase]} {
      fail "the clock of $name comes from port $root, not [lindex $root_ports $phase]"
    }
    check_annotated $drivers clock
    set late [number [get_property $pin arrival_max_rise] "the late arrival at $name"]
    set early [number [get_property $pin arrival_min_rise] "the early arrival at $name"]
    if {abs($late - $early) > 0.0005} {
      fail "early and late arrivals at $name differ ($early and $late ns)"
    }
    set clock_ps [expr {($late - [lindex $edges $phase]) * 1000.0}]

    # Data
    set cell [get_cells -of_objects $pin]
    set data_pin [get_pins -quiet -of_objects $cell -filter "lib_pin_name == D"]
    if {[llength $data_pin] != 1} {
      fail "[get_full_name $cell] has no single D pin"
    }
    set data_name [get_full_name $data_pin]
    lassign [port_path $data_pin] data_root data_drivers inversions
    if {[lsearch -exact $disc_names $data_root] < 0} {
      fail "$data_name is driven from port $data_root, not [lindex $disc_names end]"
    }
    check_annotated $data_drivers data
    set port_pin [sta::find_pin $data_root]
    if {$port_pin eq "NULL" || $port_pin eq ""} {
      fail "port $data_root has no pin"
    }
    set data_edge [expr {$inversions % 2 == 0 ? "rise" : "fall"}]
    set delays {}
    foreach limit {max min} {
      set at_flop [number [get_property $data_pin arrival_${limit}_$data_edge] \
        "the $limit arrival at $data_name"]
      set at_port [number [get_property $port_pin arrival_${limit}_rise] \
        "the $limit arrival at port $data_root"]
      lappend delays [expr {$at_flop - $at_port}]
    }
    lassign $delays late early
    if {abs($late - $early) > 0.0005} {
      fail "early and late delays from $data_root to $data_name differ ($early and $late ns)"
    }
    set data_ps [expr {$late * 1000.0}]

    set sampling_ps [expr {$clock_ps - $data_ps}]
    dict lappend values clock $clock_ps
    dict lappend values data $data_ps
    dict lappend values sampling $sampling_ps
    puts [format "channel %d phase %d %s clock %.1f ps through %d cells from %s, data %.1f ps through %d cells from %s, sampling %.1f ps" \
      $channel $phase $name $clock_ps [expr {[llength $drivers] - 1}] $root \
      $data_ps [expr {[llength $data_drivers] - 1}] $data_root $sampling_ps]
  }

  foreach kind $kinds {
    set four [dict get $values $kind]
    set spread_ps [expr {[tcl::mathfunc::max {*}$four] - [tcl::mathfunc::min {*}$four]}]
    dict lappend rows $kind [list $channel $four $spread_ps]
    if {$spread_ps > [lindex [dict get $worst $kind] 0]} {
      dict set worst $kind [list $spread_ps $channel]
    }
  }
}
lassign [dict get $worst sampling] worst_ps worst_channel
set result [expr {$worst_ps <= $budget_ps ? "PASS" : "FAIL"}]

# Report
set titles {
  sampling "Sampling instant, clock less data"
  clock "Clock arrival less p x T/4"
  data "Delay of disc from its port"
}
set out [open $::env(SPREAD_OUT) w]
foreach kind $kinds {
  puts "[dict get $titles $kind] at $corner (ps)"
  puts [format "  %7s  %7s  %7s  %7s  %7s  %7s" channel phase0 phase1 phase2 phase3 spread]
  foreach row [dict get $rows $kind] {
    lassign $row channel four spread_ps
    set fields [list $channel]
    foreach value $four {
      lappend fields [format %.1f $value]
    }
    lappend fields [format %.1f $spread_ps]
    puts $out "$corner ${kind}_channel [join $fields]"
    puts [format "  %7s  %7s  %7s  %7s  %7s  %7s" {*}$fields]
  }
}
puts $out "$corner phase_spread_channels [llength $channels]"
foreach kind {sampling clock} {
  lassign [dict get $worst $kind] kind_ps kind_channel
  puts $out "$corner ${kind}_spread_worst_ps [format %.1f $kind_ps]"
  puts $out "$corner ${kind}_spread_worst_channel $kind_channel"
}
puts $out "$corner phase_spread_budget_ps [format %.0f $budget_ps]"
puts $out "$corner phase_spread_result $result"
close $out
lassign [dict get $worst clock] clock_worst_ps clock_worst_channel
puts [format "worst sampling spread at %s %.1f ps in channel %s, budget %.0f ps, %s" \
  $corner $worst_ps $worst_channel $budget_ps $result]
puts [format "worst clock spread at %s %.1f ps in channel %s" \
  $corner $clock_worst_ps $clock_worst_channel]

if {$result ne "PASS"} {
  exit 2
}
