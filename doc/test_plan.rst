Test plan
=========

The chip is checked by self-checking testbenches at two levels. A unit bench
drives one unit against models of its neighbours. The tile benches join
one chip, 2 x 2 or 4 x 4 chips by link models under one controller (see
`Tile benches`_) and compare
everything that reaches the controller with the tile reference model. Line
and branch coverage show which RTL the tests execute, but not that a test
reached a given feature or corner case, so we also keep the functional cover
points of this plan.

Cover points
------------

The cover points are ``cover property`` statements and covergroup bins in
small modules bound into the units (``dv/cover``), so no RTL file carries
them. A ``cover property`` is named by its label (``c_xoff_data_fifo``), a
covergroup bin by covergroup, coverpoint and bin
(``cg_packet_type.packet.flush_marker``). A point counts over every instance
of its unit and every bench that binds it. The unit benches that take the
common checker list, and the link, router, matcher and timing benches, bind
the unit points. The tile benches bind all of them, including the points
that need the whole chip (the readout mode is taken from the configuration
unit) and the two points on the controller's own link, which are bound into
the tile testbench.

Packet types, error classes and sample indices are counted in the chip, at
the four points where the router hands a packet to a link transmitter. Only
a packet with hop count 0 counts, which is one the chip made itself (from
the packet builder, or a flush marker or FAILOVER report from the router),
because every packet a chip forwards has had its hop count raised. A chip
never makes a command, so the command bin counts the commands it forwards.
The random packets of the link unit benches therefore reach none of these
points.

``make coverage`` builds every bench with ``--coverage-user`` and runs every
test. Verilator writes the cover points into the same coverage files as the
line and branch points, and ``verilator_coverage`` merges them. The coverage
summary reads the points of this plan from ``dv/cover/plan.tsv`` and prints
each with its count and the tests that reached it. It fails when a point is
missing from the merged data, and when a point has a count of 0 and is not
excluded in that list with a written reason. A point that no test reaches
stays in the plan with its reason and is listed in Known issues. A
count is the number of cycles in which a property held, or of samples that
fell into a bin, summed over every chip and bench. Nothing is counted
before a unit's first reset, because random power-up state could otherwise
look like a reached point.

Verilator 5.052 evaluates a covergroup's coverpoints with the values after
the clock edge at which ``sample()`` is called, so an event sampled at its
own edge was counted with the values of the next cycle (every self-triggered
hit of a one-sample run showed up as a periodic start with three samples).
The cover modules therefore register the event and its values at the rising
edge and call ``sample()`` at the falling edge.

The same version reads the module variables of one instance for every
instance of a covergroup whose coverpoints name them, so a tile counted one
channel's (or one port's) values once for every channel. Every covergroup
therefore takes its values as arguments of ``sample()`` (``covergroup
cg_hit_samples with function sample (logic [1:0] count)``), and each
instance counts its own. The test ``cover_instances`` checks this. It drives
two instances of each chip-level cover module (channel, packet and
transmitter) with values from disjoint halves of every coverpoint, reads
the covergroup counts back from the coverage data after the run and
compares every bin of ``cg_readout_source``, ``cg_hit_samples``,
``cg_packet_type``, ``cg_error_class``, ``cg_sample_index`` and
``cg_port_mode`` with the counts of its stimulus. With the covergroups
that read module variables, 47 of its 57 bins were miscounted. Its bench is
built with ``--coverage-user`` in every run, and its data is left out of
``make coverage`` (``TEST_cover_instances_NOCOVER``), because its counts
come from a made-up stimulus.

Plan
----

The table gives each feature or corner case that the requirements name, its
cover points, and the test meant to reach them. ``make coverage`` decides
whether a point was reached and by which tests.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature or corner case
     - cover points
     - test
   * - every readout mode with every hit source
     - ``cg_readout_source.readout_x_source``: 12 bins, streaming,
       triggered and combined each with cross, self, periodic and injection
     - ``tile_modes_stream``, ``tile_modes_triggered``,
       ``tile_modes_combined``
   * - one to four samples per hit
     - ``cg_hit_samples.samples`` (one to four, at the channel) and
       ``cg_sample_index.index`` (first to fourth, hit packets a chip sends)
     - ``tile_modes_drops`` (four-sample hits), the three
       ``tile_modes_*`` readout tests
   * - each packet type
     - ``cg_packet_type.packet``: hit, tagged hit, time marker, sync marker,
       trigger summary, channel drop run, buffer drop run, register reply,
       error report, command, flush marker, each made by a chip (a command
       forwarded by one)
     - ``tile_modes_combined`` (hits, tagged hits, summaries, markers),
       ``tile_modes_drops`` (channel runs), ``tile_overflow_stream`` and
       ``tile_overflow_combined`` (buffer runs), ``tile_failover`` (flush
       marker), every tile test (replies, commands, error reports)
   * - each error class
     - ``cg_error_class.class_code``: the 16 classes of the error reports a
       chip makes
     - ``tile_modes_drops`` (CONV_TIMEOUT, LATE_DONE, CHANNEL_DROP),
       ``tile_buffer_full``
       (BUFFER_DROP), ``tile_ports_counters`` (PACKET_CRC, FIELD_CRC,
       PACKET_ABORT), ``tile_hop_loop`` (HOP_KILL), ``tile_failover``
       (CODE, LOCK_LOST), ``tile_resets_link`` (FAILOVER),
       ``tile_overflow_saturate`` and
       ``tile_overflow_stream`` (RUN_SATURATED), ``tile_ports_prbs`` (PRBS),
       ``tile_modes_counters`` (TRIGGER), ``tile_queue_overflow``
       (FIFO_OVERFLOW), STALE_EPOCH excluded (see below)
   * - hit buffer overflow with its runs sent, a channel run folded into a
       buffer run, and runs that saturate
     - ``cg_packet_type.packet.buffer_drop_run``,
       ``cg_error_class.class_code.buffer_drop``,
       ``cg_error_class.class_code.run_saturated``
     - ``tile_overflow_stream``, ``tile_overflow_combined``,
       ``tile_overflow_saturate``
   * - sync markers dropped by the full hit buffer: a place after a pending
       run or after the last record written, several markers at one place,
       two places, a fifth place counted at the newest, a count that wraps,
       a discarded run whose place moves back or merges, a run crossed by a
       dropped sync marker, and markers that pass the matcher together
     - ``c_lost_place_at_run``, ``c_lost_place_after_record``,
       ``c_lost_place_shared``, ``c_lost_places_two``,
       ``c_lost_place_bumped``, ``c_lost_count_wrapped``,
       ``c_lost_place_discard_moved``, ``c_lost_place_discard_merged``,
       ``c_lost_place_read``, ``c_run_crossed_fold``,
       ``c_markers_passed_together``
     - ``tile_lost_summaries``, ``tile_lost_marker_pair``,
       ``tile_lost_discard``, ``tile_stale_six_syncs``,
       ``tile_stale_two_places``, ``tile_cross_four_syncs``, the
       ``buffer_lost_*``, ``buffer_design_*`` and ``matcher_lost_*`` tests
   * - the matcher's running sum of sync jumps: a load with more than three
       syncs pending, a jump sum of dropped markers taken off, a record
       decided stale by its epoch, and the decided time taken from the read
       floor, also before any record has left stage 1
     - ``c_sync_load_many_pending``, ``c_lost_delta_passed``,
       ``c_stale_by_epoch``, ``c_decided_from_read_floor``,
       ``c_decided_from_reset_floor``
     - ``tile_burst_syncs``, ``matcher_design_sync_held``,
       ``matcher_design_lost_sum``, ``matcher_design_startup_held``,
       ``matcher_burst``, ``matcher_burst_combined``, ``matcher_lost_many``
       and ``matcher_stale``
   * - each port mode
     - ``cg_port_mode.mode`` (normal, loopback, PRBS at the transmitter),
       ``c_tx_loopback_char``, ``c_rx_prbs_char_checked``,
       ``c_rx_prbs_error``
     - ``link_loopback``, ``link_prbs``, ``tile_ports_loopback``,
       ``tile_ports_prbs``
   * - XOFF on every port kind (see `Flow control`_)
     - ``c_xoff_data_fifo``, ``c_xoff_command_queue``,
       ``c_tx_held_by_xoff``, ``c_xoff_to_controller``,
       ``c_xoff_from_controller``
     - ``router_fifo_threshold``, ``review_cmd_queue_flow``, ``link_xoff``,
       ``tile_backpressure``
   * - route change with packets on the old and the new upstream port
     - ``c_route_change_old_line_busy``, ``c_route_change_with_backlog``,
       ``c_route_change_in_flight``
     - ``tile_route_change`` (its phase without hold), ``tile_failover``,
       ``tile_trig_route`` (backlog only)
   * - failover in flight
     - ``c_failover_old_line_busy``, ``c_failover_with_backlog``,
       ``c_failover_in_flight``
     - ``tile_failover`` (the downward line cut), ``tile_resets_link``
       (backlog only)
   * - one-way link cut: only the line from a chip to its parent dies
     - ``cg_error_class.class_code.lock_lost``,
       ``c_route_change_with_backlog`` (the releasing write moves the held
       chip with its backlog)
     - ``tile_cut_one_way``
   * - far-end state back at XON when the receiver loses lock or enters a
       soft link reset
     - ``c_rx_unlocked_far_xoff`` (the far end's XOFF still held in the
       first cycle without lock)
     - ``link_unlock_xon``, ``tile_cut_queue``
   * - command queue overflow after a one-way cut, and the releasing write
       sent again
     - ``c_command_queue_overflow`` (a packet dropped at the full queue of
       the upstream port), ``cg_error_class.class_code.fifo_overflow``
     - ``tile_cut_queue``
   * - counter wrap inside a trigger window
     - ``c_trigger_window_spans_wrap``
     - ``tile_time_wrap``, ``matcher_wrap``
   * - sync with hits pending
     - ``c_sync_with_channel_hits`` (hits in the channel FIFOs at the
       load), ``c_sync_with_buffered_hits`` (records in the hit buffer)
     - ``tile_time_wrap`` (its first phase), ``tile_sync_pending``
   * - a new ``PERIOD`` written between periodic firings, where a power of
       two is in force at once and any other value from the next firing or
       from a sync load that comes first (2048 to 2501, 2501 to 1024, 1024
       to 1001, 1001 to 2501, and 2501 to 1777 followed by a sync)
     - none of its own
     - ``tile_periodic_new_period``, which checks every firing of the root
       against the rule, the model and ``adc_start``, and
       ``timing_design_smoke`` (a change from 256 to 300 just before a sync)
   * - receive-phase re-pick between probe and sync
     - ``c_repick_between_probe_and_sync``
     - ``tile_repick_relock``, ``tile_probe_step``
   * - trigger exactly L ticks after its stamp
     - ``c_trigger_age_equals_latency``
     - ``tile_modes_exact_latency``, ``matcher_exact_L``
   * - lowest matching ID with live IDs more than eight apart, across ID
       127 and a turn of the ID ring (see `Lowest matching trigger ID`_)
     - no point of its own
     - ``matcher_lowest_id``, ``matcher_spread``, ``tile_tags_lowest_id``,
       ``matcher_design_spread``
   * - data FIFO overflow from a far end that ignores XOFF
     - ``cg_error_class.class_code.fifo_overflow``
     - ``tile_queue_overflow``
   * - time or sync marker next to a pending hit-buffer run: the run
       written ahead of the marker, discarded with one entry free, and kept
       pending while the marker is dropped with none free
     - ``cg_error_class.class_code.run_saturated``,
       ``cg_error_class.class_code.buffer_drop``
     - ``tile_markers_full``
   * - hit-buffer run that takes records of a later epoch after a dropped
       sync marker: the span saturated, one ``RUN_SATURATED`` event, and the
       run counted by every trigger whose window holds its hits of either
       epoch
     - ``cg_error_class.class_code.run_saturated``,
       ``cg_error_class.class_code.buffer_drop``
     - ``tile_span_resync``, ``tile_span_epochs`` and ``tile_span_window``
       (known failures), ``buffer_epoch_above``, ``buffer_epoch_below``,
       ``buffer_epoch_channel_run``
   * - a STALE_EPOCH report, which needs a fifth place of dropped sync
       markers in one buffer fill
     - ``cg_error_class.class_code.stale_epoch``
     - excluded: no tile test builds a fifth place (the matcher's unit
       tests check the stale decision)
   * - error events of one class on every channel in the same cycle,
       and several such cycles within one report gap
     - ``cg_error_class.class_code.late_done``,
       ``cg_error_class.class_code.conv_timeout``,
       ``cg_error_class.class_code.channel_drop`` (no point of their own)
     - ``tile_errors_late_done``, ``tile_errors_channel_drop`` and their
       8-channel versions ``tile_errors_late_done_8`` and
       ``tile_errors_channel_drop_8``, and ``builder_design_event_counts``
       (64 and 65 events of a class in one cycle at the packet builder's
       inputs, against the bench's model of the error collector)
   * - tile time reaching 2^24 from reset without a sync
     - ``cg_packet_type.packet.time_marker`` (no point of its own)
     - ``tile_markers_reset``, registered only with ``TILE_TARGETS=1``
       because it runs about 16.8 million cycles
   * - fine time *q* of each value in a channel FIFO entry
     - ``cg_fine_entry.q.q0`` to ``q3`` (a hit stamped with fine time
       written as its own entry)
     - ``channel_fine``, ``tile_fine_stream`` and the other tile fine-time
       tests
   * - nonzero fine time that did not come from the channel's own edge
     - ``cg_fine_nonzero_source.source.cross_trigger``,
       ``cg_fine_nonzero_source.source.injection``
     - ``channel_fine``, ``tile_fine_inject_order``
   * - both hit packet layouts with fine time, and the continuation sample
     - ``c_fine_hit_packet``, ``c_fine_tagged_hit_packet`` (an event taken
       by the packet builder), ``c_fine_tagged_hit_continuation`` (a later
       sample of a tagged fine-time hit leaving the matcher untagged)
     - ``tile_fine_mode_switch``, ``tile_fine_triggered``, ``matcher_fine``
   * - ``MODE.fine`` taking effect at a sync load, both ways
     - ``c_fine_on_at_sync_load``, ``c_fine_off_at_sync_load``
     - ``tile_fine_mode_switch``
   * - a phase stopped high, stopped low or never started while fine time
       is on (an edge seen while a phase has not risen for 64 cycles)
     - ``c_fine_phase_stopped_high``, ``c_fine_phase_stopped_low``,
       ``c_fine_phase_never_started``
     - ``tile_fine_stopped_phase``
   * - delta-coded pairs in both formats
     - ``cg_pair_format.format``: ticks, quarter ticks (a pair packet
       leaving the packet builder)
     - ``builder_design_pairs`` and the ``builder_*`` tests
   * - a pair whose entry B is the next sample of entry A's hit, and a pair
       with a delta of 127
     - ``c_pair_next_sample``, ``c_pair_delta_127``
     - ``builder_design_pairs``
   * - a single hit packet where a pair would form but for the bound of
       15 pairs, and an untagged hit kept single by the sample-index rule
     - ``c_single_pair_bound``, ``c_single_sample_rule``
     - ``builder_design_pairs``
   * - the reference cut by each cause
     - ``cg_reference_cut.cause``: drop run, time marker, sync marker, the
       builder's ``reference_cut`` input (a cut counts only while a
       reference exists)
     - ``builder_design_limit`` (drop runs), ``builder_design_pairs``
   * - a loss marker of each class, a loss added to an unread marker, and a
       pending loss written as a marker
     - ``cg_loss_marker.class_code``: PACKET_CRC, PACKET_ABORT, HOP_KILL,
       FIFO_OVERFLOW, CODE, LOCK_LOST; ``c_loss_marker_coalesced``,
       ``c_loss_marker_pending``
     - ``router_design_marker_crc``, ``router_design_marker_abort``,
       ``router_design_marker_hop_kill``, ``router_design_marker_full``,
       ``router_design_marker_sop_lost``, ``router_design_marker_lock``,
       ``router_design_marker_reset``, ``router_design_marker_coalesce``,
       ``router_design_marker_random``

The route points are taken when the upstream port changes. A change by a
``ROUTE`` write or by failover is *in flight* when the old port's
transmitter still has a packet on the line (``old_line_busy``), which then
finishes on the old port, while other packets wait in the router for the new
port (``with_backlog``: the local source or any data FIFO).

The ordered route change sets hold first, and a held chip sends nothing on
its old upstream port, so its releasing write never meets a packet on the
old line. The specification also allows a ``ROUTE`` write without hold that
moves a chip in mid-traffic (the packet on the line finishes on the old
port, the next one takes the new port). ``tile_route_change`` ends with two
such writes while the moved chip's subtree streams, north and then back
west. The two paths can then deliver the subtree's packets to the controller
in another order than the chip sent them, so the test puts each stream back
into the order in which the chip started the packets on its two lines
(recorded by monitors on both lines) before the model compares it. Nothing
may be lost or duplicated, and no hit may start on the old line after the
move. Each of these writes is answered before the old parent's
``COMMAND_MASK`` drops the chip and the new parent's takes it, as in the
ordered change.

The route tests count every reply of a route change. The bench's usual
command tasks match a reply by chip and address and drop a late one at the
next batch, so a second execution of a ``ROUTE`` write would pass there as
the reply to the ``ROUTE`` read that follows it. The route changes of
``tile_route_change``, ``tile_route_change_4x4``, ``tile_trig_route``,
``tile_failover`` and ``tile_route_hold_commands`` are one bench task that
follows the specification's ordered procedure. It keeps every reply that
reaches the controller from the hold write until a settling time after the
last command, and fails when any chip sends more replies than it owes or
sends them out of order. A held ``ACTION`` write probes the moved chip's new
upstream port, and the monitors on its north and west lines count its
PROBEs, which must number exactly one. In ``tile_route_hold_commands`` that
write is refused, and no PROBE may leave. The releases after a failover in
``tile_failover`` and the writes without hold are counted the same way. The
test argument ``+old_route_order`` opens the new parent's ``COMMAND_MASK``
before the held commands instead, which lets a copy of the releasing write
through the new parent be executed a second time. No registered test sets
it.

``tile_cut_one_way`` cuts only the line from the chip at row 1, column 1 to
its parent, four characters into one of the chip's packets, while every chip
streams a burst that backs up the controller's link. The test then follows
the recovery of the specification and moves the chip west. The scoreboard
finds the hits that were lost, which must be exactly the chip's packets
started on the dead line from the cut to the hold reply, and their number
plus the hold reply must equal ``PKT_OUT`` of the chip's old port minus
``PKT_IN`` of the parent's port. The parent's ``ABORT`` must show the packet
cut on the line, and every other record of every chip must arrive once and
in order. A second phase mends the north line, cuts the west line while the
chip sends nothing, and moves the chip back north. There the counters must
show the hold reply as the only loss, on a line that had carried packets
before, and ``ABORT`` must stay at 0. ``dv/tile_cut/planted_faults.sh`` runs
the test on a copy of the tree with one of three deliberate test bugs in the
test itself: the loss counted as ``PKT_OUT`` - ``PKT_IN`` - ``ABORT``, the
recovery without hold, and the recovery without step 2. The test must fail
on each.

``link_unlock_xon`` holds a packet in transmitter B with XOFF from A and
then makes receiver B lose lock, first by three code errors with
``LOCK_CFG.errors`` at 3, then by a dead line from A, and last by a reset of
receiver B alone. Each time ``far_xoff`` of B must still be set in the first
cycle without lock and clear in the next one (in the reset, from its first
cycle), and the held packet must start at B's first character boundary that
sees XON, or at the next one when a flow-control character is due there.
After the relock B must stay at XON although A's state is XOFF, until A
sends its XOFF again, which B must then follow. The line model of the link
bench applies the rule in every link test. It expects ``far_xoff`` at 0 in
every cycle after a cycle without lock, and a return to XON by loss of lock
exactly one cycle after ``locked`` falls.

``tile_cut_queue`` uses the rogue far end on the free south port of the chip
at row 1, column 1 as a chip below that chip. The chip's ``COMMAND_MASK``
holds only that port, so the chip forwards there every command for another
ID, and the port is in PRBS mode for a ``PORT_TEST_TIME`` of 24,000 cycles,
so the forwarded commands wait in the chip's command queue. Three commands
for the rogue's ID (100) are sent. In the run with seed 92, two of them are
in the queue at the cut, which holds the chip's upstream port at XOFF, and
the third waits in the parent. The line from the chip to its parent is cut
four characters into one of the chip's packets while every chip streams.
Once the parent has lost lock its far-end state toward the chip is XON
again, so it forwards the third command, the hold write and the releasing
write. The hold write takes the fourth slot and the releasing write is
dropped. The controller follows the recovery of the specification and sends
the releasing write again when it has had no reply for ``PORT_TEST_TIME``
plus four command times and a round trip. The test checks the following.

* The test replays the command queue from the commands that a monitor saw
  the parent send down the line, the PRBS window and the times at which the
  forwarded commands reach the rogue. It fails when two of these events come
  within 100 cycles of each other, because the replay cannot order them. At
  least two commands must be in the queue at the cut, exactly the first
  releasing write must be dropped, and ``FIFO_OVERFLOW`` of the chip's north
  port must rise by the number dropped. The chip's ``FIFO_OVERFLOW`` reports,
  lost on the dead line or received by the controller, must count the same.
* The lost packets are those that the monitor of the chip's north line saw
  start on the dead line. They may only be hits, which the scoreboard must
  find missing and nothing else, the ``FIFO_OVERFLOW`` report and, last, the
  hold reply. ``PKT_OUT`` of the chip's north port must equal every packet
  that monitor saw, ``PKT_IN`` of the parent's port those that reached the
  parent before the cut, and their difference the lost ones. The parent's
  ``ABORT`` rises by the packet in progress at the cut.
* Every command is executed at most once. After the cut the chip's replies
  on its north line are the hold reply alone, and those on its west line are
  the releasing reply followed by the replies to the reads sent after it, in
  order. The rogue receives each of its three commands once, in order, after
  the PRBS mode has ended.

Both tests were also run on a copy of the tree whose receiver keeps the far
end's XOFF without lock, a deliberate test bug made by reverting the
receiver change there. ``link_unlock_xon`` fails there at its first loss of
lock. In ``tile_cut_queue`` the parent sends the chip no command after the
cut and the ``FIFO_LEVEL`` read of the parent in step 2 gets no reply, so
the test fails there.

``tile_flush_link_reset`` gives the chip at row 1, column 1 the failover
mask {north, west} and writes ``LINK_RESET`` for its upstream port north
while every chip streams. The reset makes the chip fail over to west and
enter hold. A monitor on the chip's north transmitter keeps lock by the
parent's ``LOCK_CFG``, as the parent's receiver does, and must see the flush
marker (old 0, new 3) as the only packet that starts there after the reset,
within 1,000 cycles of its start. A monitor on west must see the FAILOVER
report (source 3, count 1) as the only packet there by the time the
controller has the report and the marker. The controller then clears hold by
the release after a failover, and every record of every chip must arrive
once and in order, including the hits the chip took while held. The
parent's ``LOCK_LOSS`` must not move.

``tile_markers_full`` holds the root's hit buffer full in triggered readout
with ``LATENCY`` at 16,383, so nothing leaves the banks for about 16,700
cycles. In that time two syncs and a 2^24 crossing bring five markers. The
first sync marker meets a pending run with four entries free, and the run
is written ahead of it. The second meets another run with one entry free
and discards it. The time marker of the crossing finds no entry free and
is dropped, and the run pending there keeps growing. ``SYNC_BASE`` and the
SYNC correction place the loads so that each moves the time into another
block. Each run lies in its own trigger window, which holds only dropped
hits, so the run counts reach the controller through the summaries.

The ``tile_span_*`` tests fill the root's buffer in the same way and then
send three syncs with correction 0, so every load takes the time back to
``SYNC_BASE`` plus the cycles since its commit and no time marker is made.
The markers of the first two syncs each close a run and together use up the
four reserved entries. The marker of the third sync (C) finds no entry free
and is dropped, so the hits of epoch C join the pending run R3 and saturate
its span. Their stamps lie above R3's first stamp. Every trigger whose window
holds hits of R3, in epoch B or C, must count the whole run. A saturated run
is decided only once its first stamp plus 2^17 - 1 is decidable, so each
test runs about 265,000 cycles.

``tile_span_epochs`` has a trigger come in epoch C over hits of epoch C
only. ``tile_span_window`` sets ``POST`` to 2,000 and has the trigger come in
epoch B, with a window that starts after R3's hits of epoch B and reaches
over those of epoch C. Both summaries must count R3. ``tile_span_resync``
holds both triggers and sends a fourth sync once R3 is decided, after which
every summary must count R3 as well.

The ``tile_burst_*`` tests load syncs while a triggered burst leaves the
root. ``tile_burst_syncs`` sends 1,800 single-sample hits to the eight
channels in turn, one every 8 cycles, inside the window of one trigger
(``POST`` = 14,328, so the last hit lies on ``T + POST``). The burst leaves at
one packet per 360 cycles, and four syncs 20,000 cycles apart, the first
5,000 cycles after the last hit, load while it does. Every hit must leave
tagged, the summary must count 1,800, and ``STALE`` must stay 0.
``tile_burst_syncs_sparse`` spaces the syncs 150,000 cycles apart, and
``tile_burst_combined`` sends 591 hits with three channel drop runs in
combined readout and five syncs.

The ``tile_cross_*`` tests hold the root's upstream port at XOFF until its
buffer is full and a run R3 is pending, then load four more syncs whose
markers are dropped, so R3 is pending across all four. The first hit after
the last load must saturate R3 with one RUN_SATURATED report from source 63,
although its two epoch bits equal R3's. ``tile_cross_one_sync`` drops one
marker only, and ``tile_cross_channel_run`` lets a channel drop run join the
saturated run in combined readout, which the summary's drop count shows.
``tile_cross_channel_first`` raises ``HORIZON`` to 3,400 so that the channel
run is the first record after the drops. It is a known failure (see Known
issues).

A sync meets hits in the channel FIFOs only if the root loads it within
``HORIZON`` of their edges. The root loads a sync 200 to 400 cycles after
its commit, and an edge after the commit has no tile time the model can
predict, so ``tile_time_wrap`` raises ``HORIZON`` to 1000 for its first
phase and puts the edges in the 40 cycles before the commit.

Every far end on the tile obeys XOFF, so ``tile_queue_overflow`` adds one
that does not, a packet source on the free south port of the last chip of
the 2 x 2 tile with 8 channels a chip. It sends hit packets of its own source
ID (100) with a sequence number in the stamp. While the
controller holds XOFF, it sends 40 packets back to back, so the chain of
FIFOs up to the root fills, the chip sends it XOFF and its port's data FIFO
fills to eight. With nothing draining, every later packet must be dropped.
The test counts the packets that left the chip before the release on the
line monitor of its upstream link, and expects exactly those and the next
eight to reach the controller, once each and in order. ``FIFO_OVERFLOW`` of
the port must equal the number of packets that did not arrive, and the chip's FIFO_OVERFLOW
error reports (source 2, hop count of the chip's depth) must add up to it.
A ``FIFO_LEVEL`` read sent during the block must return eight, and every
other port's ``FIFO_OVERFLOW`` must stay at zero. The other chips' hits are
compared with the model as in every tile test. The chip's own hits are
placed before the block, so that only the added source competes for its
upstream port while the FIFO fills, which keeps the dropped packets a
contiguous run.
The overflow tests run on the 2 x 2 tile with 8 channels a chip and fill
the root chip's hit buffer. In ``tile_overflow_combined`` nothing is
decidable for ``LATENCY + PRE + G`` = 12,544 ticks, so the model predicts
every record and the run exactly, including a channel run that reaches the
full buffer and a trigger whose window covers only the run's tail. In
streaming readout every record is decidable at once, so
``tile_overflow_stream`` holds the root's output with XOFF from the
controller. How many decided records then wait between the banks and the
line is not specified, so the model cannot place the first drop. The test
instead checks that every record the model predicts is either sent in order
or covered by a buffer run that starts at it and covers exactly its count,
with a channel run counting its own count (all records up to the next one sent, for a saturated run). ``BUF_DROPS``
and the ``BUFFER_DROP`` events must equal the records covered, a channel
run counting one, and there must be one ``RUN_SATURATED`` event for each
saturated run. The test makes three runs: one at the end of the fill
with a channel run folded in, one at ``RUN_ROOM`` 16 during the drain, and
one at ``RUN_ROOM`` 2047 that stays pending until the buffer is empty and
saturates past 1023 hits.
``tile_overflow_saturate`` saturates a channel run with ``HORIZON`` 16384.

The ``tile_errors_*`` tests give every channel of every chip an error event
in the same cycle. ``tile_errors_late_done`` drives ``adc_done`` on every
channel with no conversion running in three cycles 400 cycles apart, so the
first LATE_DONE report leaves after the first cycle and the next one must
carry the other two. A cross trigger then meets a converter that takes 24
cycles with ``CONV_TIMEOUT`` at 16, so every channel aborts in one cycle
(CONV_TIMEOUT) and its answer comes late in one cycle (LATE_DONE).
``tile_errors_channel_drop`` starts every channel with seven cross triggers
20 cycles apart and 3-cycle conversions. The first four fill the channel
FIFOs, and each of the last three drops a hit on every channel in one cycle.
A trigger whose window holds only the drop runs counts them in its summary.
Both run in triggered readout, so the hits themselves never reach the
controller and the tests stay short. In each, the reports of a class must
add up to the model's count, the model must count the events the stimulus
makes, one report must carry more than one cycle's events, and
``CH_LATE_DONE`` and ``CH_TIMEOUTS``, or ``CH_HITS`` and ``CH_DROPS``, are
read for every channel. The 64-channel tests run on ``tile_1x1`` and the
8-channel versions on ``tile_2x2_8``, where the reports of the lower chips
also pass the router of the chips above.

Flow control
~~~~~~~~~~~~

XOFF is raised by a port's own queues and obeyed by the far transmitter, so
we cover it once per kind of port rather than per port number.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - port kind
     - event
     - cover point
   * - chip-to-chip port, toward a child
     - the data FIFO reaches 6 packets and the port turns XOFF
     - ``c_xoff_data_fifo``
   * - upstream port, from a parent or the controller
     - the command queue reaches 2 packets and the port turns XOFF
     - ``c_xoff_command_queue``
   * - upstream port, toward a parent or the controller
     - a packet waits because the far end sent XOFF
     - ``c_tx_held_by_xoff``
   * - controller's link, root to controller
     - the controller holds the root's XOFF
     - ``c_xoff_to_controller``
   * - controller's link, controller to root
     - the controller sends XOFF to the root
     - ``c_xoff_from_controller``

Points not reached
------------------

Every point of the plan is reached by a test of ``make coverage``, so
``dv/cover/plan.tsv`` excludes none. The summary still flags an excluded
point that a test does reach, should one be excluded again.

Tile benches
------------

Most tile tests run on the 2 x 2 tile with 8 channels a chip
(``tile_2x2_8``), because their subject does not depend on the channel
count and such a chip simulates several times faster than one with 64
channels. The tests of the channel side at full width (the merge,
cross-trigger fan-out, a full hit buffer fed by every channel, and the
channel counters through ``CH_SELECT``) run on a single 64-channel chip
under the controller (``tile_1x1``). That chip is the root, so it forwards
nothing, and every check of these tests is made on it. The 2 x 2 tile of
64-channel chips (``tile_2x2``) runs ``tile_route_change`` and
``tile_failover``, for the reasons in the table, and ``make burst-target``.
``tile_align_4x4`` runs on the 4 x 4 tile at 8 channels a chip.

A test moved to 8 channels keeps its checks. Where it placed hits on fixed
channels above 7, the channels are now taken from the top of the chip or
modulo the channel count, so the stimulus at 64 channels is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - test
     - bench
     - what it covers there
   * - ``tile_bootstrap_regs``
     - ``tile_1x1``
     - The register map, every register class with its read-back and the
       front-end pins of all 64 channels, the root's packet counters,
       probe and sync, on the one chip. The register map of a chip below
       the root is not read in this test. Every test on ``tile_2x2_8``
       bootstraps four chips on the default ID and reads back each chip's
       ``ROUTE``.
   * - ``tile_modes_stream``, ``tile_modes_triggered``,
       ``tile_modes_combined``
     - ``tile_1x1``
     - Each readout mode with self, cross (fan-out to channels in both
       halves of the merge), periodic and injected hits, the trigger
       counters and the channel counters of channels 0, 4, 31, 40 and 60.
       Triggers and syncs are not forwarded to another chip here.
       ``tile_triggered``, ``tile_sync_pending`` and ``tile_trig_route``
       cover forwarding on ``tile_2x2_8``.
   * - ``tile_modes_cross_only``, ``tile_modes_drops``
     - ``tile_1x1``
     - The cross trigger alone in every readout mode, and four-sample
       hits, drop runs, horizon overruns and conversion deadlines with the
       counters of channels 10, 20, 30, 40, 41, 50 and 51, on one
       64-channel chip.
   * - ``tile_buffer_full``, ``tile_buffer_stale``
     - ``tile_1x1``
     - Unchanged in what they check: only chip 0 was ever hit, and it is
       now the only chip.
   * - ``tile_time_wrap``, ``tile_time_marker``
     - ``tile_1x1``
     - The wrap inside trigger windows, the time markers next to hits of
       equal stamp on several channels and the landing of a sync on a
       multiple of 2^24, on the root only. Alignment of the deeper chips'
       time is covered by ``tile_align`` and ``tile_align_4x4``.
   * - ``tile_modes_counters``
     - ``tile_2x2_8``
     - Every port counter of every connected port of the tree, the packet
       counts along it, and the channel counters of all 8 channels of each
       chip after traffic. Channel counters above channel 7 are read by the
       tests on ``tile_1x1``.
   * - ``tile_stream``
     - ``tile_2x2_8``
     - Streaming from four chips with one to four samples a hit, and equal
       stamps on every channel of each chip (every seventh channel at 64
       channels).
   * - ``tile_tags_lowest_id``
     - ``tile_1x1``
     - The tag of hits that several live triggers match, on the root only.
       One chip is enough, and its TRIG ages are known exactly.
   * - ``tile_triggered``, ``tile_probe_step``,
       ``tile_modes_exact_latency``, ``tile_modes_periodic``
     - ``tile_2x2_8``
     - As before, with the hits at the window edges, on the forced channel
       or at the probe step placed on the top channels of the chip or
       modulo the channel count.
   * - ``tile_sync_pending``
     - ``tile_2x2_8``
     - As before, but its six random hits a chip now take six different
       channels. With a shared channel a hit could be moved past the first
       sync's commit, where the model knows no tile time.
   * - ``tile_route_change``
     - ``tile_2x2``
     - Unchanged. With 8 channels a chip its phase without hold found the
       old line idle at both moves, so ``c_route_change_old_line_busy`` and
       ``c_route_change_in_flight`` were not reached.
   * - ``tile_failover``
     - ``tile_2x2``
     - Unchanged. On ``tile_2x2_8`` the copy of the releasing ``ROUTE``
       write through the new parent was executed a second time after
       ``CMD_ENABLE`` had moved. Its reply was taken for the read-back that
       follows the write, and the read-back's own reply then came as an
       unexpected reply, which fails the test.
   * - ``tile_align``, ``tile_backpressure``, ``tile_bitflips``,
       ``tile_chip_reset``, ``tile_link_reset``, ``tile_modes_port_test``,
       the ``tile_ports_*`` and ``tile_resets_*`` tests, ``tile_trig_route``,
       ``tile_repick_relock``, ``tile_hop_loop``,
       ``tile_route_hold_commands``, ``tile_route_stale_probe``
     - ``tile_2x2_8``
     - As before, with random hits spread over 8 channels a chip.

Replies at the controller
-------------------------

The tile benches account for every reply that reaches the controller. A
command batch (``run_commands`` and every task built on it, such as
``write_reg``, ``read_reg`` and ``expect_reg``) waits 30,000 cycles plus
2,000 cycles a command from its sending and ends as soon as every command
is answered. A command that has no reply by then fails as missing, and a
reply that answers no open command of the batch fails as an extra, which is
how a second execution shows. A reply that arrives after its batch has
ended is late. It fails at the start of the next batch, or at the end of
the test, which waits 3,000 cycles plus 600 cycles a hop of the deepest
chip before it looks.

A test that takes a reply outside a batch does so explicitly. It sends the
command with ``send_owing`` and takes the reply with ``take_owed_replies``,
for example a ``PORT_MODE`` write whose reply waits behind the test mode it
sets, or it reads the reply queue itself, as the route-change ledger, the
``SYNC_BASE`` broadcast, ``tile_queue_overflow`` and the throughput target
do. A command that gets no reply is declared with ``send_unanswered`` or
``expect_no_reply``, and a reply to it fails. This covers the hold write of
a one-way cut, whose reply goes into the dead line, a held command that the
chip refuses, a command for an ID that no chip has, commands that a port in
loopback returns unread, commands that an injected bit flip spoils on the
controller's link, and a ``PORT_MODE`` write whose reply leaves when the
chip's own test mode ends but reaches a parent port that is still in PRBS.
The receiver of a port in PRBS passes what it takes only to its checker, so
that reply is lost, and the test finds it on the line instead, arriving
before the parent's mode can have ended.

Hit buffer bench
----------------

The hit buffer bench (``buffer_tb``) drives records into the unit's input
one per cycle, as the merge does, and takes the output with a random ready
that is high in three cycles of four on average. Every test first fills the
buffer with the output held. The banks take single records until 2,044
entries are used and the output stage holds three more, so the first 2,047
records are taken and the next ones open a buffer run with four entries
free.

``buffer_fold_run`` then releases the output and expects the taken records,
one buffer run folded from the dropped ones and the records taken after it.
Its scenarios cover channel runs that join, span and count saturation, a run
across the counter wrap and hits that arrive while the buffer drains.

The other tests keep the output held until every record is in, so the free
entries follow from the records taken. The bench model predicts the whole
output from the rules of the hit buffer. A marker writes the pending run
ahead of itself with two or more entries free, discards it with one and is
dropped with none, and every hit or channel run that arrives while a run is
pending joins it. The test compares every output record and the numbers of
``BUFFER_DROP`` and ``RUN_SATURATED`` pulses exactly, where a dropped hit,
channel run or marker counts one. It also checks the last run against its
epoch, first stamp, span and count worked out from the records sent. In
each of these tests two sync markers first close a run each and use up the
four reserved entries, so the run under test is pending with no entry free.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - test
     - records after the reserved entries are used
     - last run
   * - ``buffer_epoch_above``
     - 6 hits, a dropped sync marker with a jump of -8, 5 hits with stamps
       above the run's first stamp
     - span 2^17 - 1, count 11, one ``RUN_SATURATED``
   * - ``buffer_epoch_below``
     - hits stamped 222 to 226, a dropped sync marker with a jump of -8,
       hits stamped 220 to 226, a second dropped sync marker, a hit and a
       channel run of 1,020 hits
     - span 2^17 - 1, count 1023, one ``RUN_SATURATED``
   * - ``buffer_epoch_channel_run``
     - 4 hits, a dropped sync marker with a jump of +100, a channel run of
       5 hits and a hit
     - span 2^17 - 1, count 10, one ``RUN_SATURATED``
   * - ``buffer_marker_keeps_run``
     - 30 hits, a dropped time marker and 50 hits, all in one epoch
     - span 158, count 80, no ``RUN_SATURATED``

Fine-time sampler
-----------------

The unit bench ``nbk_fine_sampler_tb`` drives one ``nbk_fine_sampler`` with
``clk`` at 64 MHz (a period of 15,625 ps) and the three phases from the DLL
model, and checks ``level`` and ``fine`` in every cycle against a reference
model of its own. The bench runs on a 1 ps time step.

The DLL model (``nbk_dll_model``, in ``dv/common`` so that the tile bench can
use it too) raises phase *p* after every rising edge of ``clk`` by *p*/4 of
the period, rounded to the picosecond (3,906, 7,813 and 11,719 ps), and holds
it high for half a period. Each phase can be moved off that position by a set
number of picoseconds, stopped high, stopped low, or kept from ever starting.
A stopped phase finishes its current half period, so stopping it never makes
an extra edge. The settings are parameters and tasks. A new offset is taken
at the next ``clk`` edge and a new mode at the phase's next rise.

Reference model
~~~~~~~~~~~~~~~

The model records every rising edge of ``clk`` and of each phase, and every
change of ``disc``, as they happen. The expected values therefore come from
the edges that the DLL model made, not from their nominal positions. Window
*n* is made of the phase edges between ``clk`` edges *n* and *n* + 1 and of
``clk`` edge *n* + 1 itself. A sample is high when ``disc`` rose before the
sampling instant and had not fallen by then. In the cycle after edge *n* + 2
the model expects ``level`` to be the phase-0 sample at edge *n* + 1, and
``fine`` to be q of window *n*, the index of the first high sample in the
order phase 1, 2, 3, 0 (0 if none is high). With ``fine_enable`` at 0 it
expects ``fine`` = 0.

An edge in the same time step as a sampling instant races the flop, so the
model accepts either value of that sample. The window is 0 ps, so an edge one
picosecond away from an instant has exactly one correct result. ``level`` and
``fine`` are judged as a pair, because the phase-0 sample feeds both. An edge
exactly on ``clk`` edge *n* + 1, for example, may give ``level`` high a cycle
early with q = 3 of window *n*, or a cycle later with q = 0 of window *n* + 1,
and nothing else. In Verilator a pulse driven with a blocking write wins
the race and one driven with a nonblocking write loses it, so the bench
drives half of its pulses each way and sees both outcomes.

A phase sample reaches the ``clk`` domain only through its resolving flop,
so the model counts it only when the phase rose once in window *n* and once
more in window *n* + 1. Otherwise (a stopped or never started phase) the flops
hold an older value, and the model allows either value for that sample. q
must then still agree with the other three samples, while ``level`` is
checked exactly.

Every rise of ``level`` is matched to its discriminator edge, which must lie
between the two phase-0 samples that bracket the rise, so the coarse stamp
(the cycle two before the rise) is checked as well. ``level`` and ``fine``
may change only in the time step of a ``clk`` edge. ``level`` is a two-flop
synchronizer without reset and is checked in every cycle, reset included.
``fine`` is checked after every ``clk`` edge at which ``rst`` was low. After
an edge with ``rst`` high its value is only counted.

Tests
~~~~~

A *sweep* places one rising edge at every offset from 0 to 15,624 ps after
a ``clk`` edge, in 1 ps steps, one pulse every 5 cycles. Each pulse stays
high for 2 cycles plus up to one period and low for at least 2 cycles. The falling edges also take every offset once, so every sampling
instant sees a rising and a falling edge exactly on it. A sweep takes 78,125
cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - stimulus and what it checks besides every cycle
   * - ``fine_sampler_ideal``
     - A sweep with ideal phases and ``fine_enable`` at 1, then at 0. The
       cycle in which ``level`` rises must be the same in both sweeps at
       every offset except 0, where the race allows either cycle.
   * - ``fine_sampler_offsets``
     - Sweeps with every phase +300 ps, every phase -500 ps, the uneven
       sets (+300, -500, +150) and (-800, +600, -350) ps, the first of them
       also with ``fine_enable`` at 0, and phase 1 moved by +4,000 ps to lie
       after phase 2. The last one checks that q names the first high
       sample in phase order, whatever order the instants have.
   * - ``fine_sampler_stopped``
     - A sweep with ideal phases, then each phase stopped high and stopped
       low in turn, all three stopped high, and phase 1 high with phase 3
       low at ``fine_enable`` 0, each with a sweep. ``level`` must rise in the
       same cycle as in the ideal sweep at every offset but 0. The log
       counts how q was spoiled, as the q ideal phases would give against
       the q seen.
   * - ``fine_sampler_never_started``, ``fine_sampler_never_started_phase2``
     - All three phases, or phase 2 alone, never started
       (``+never_started=7`` and ``2``), a sweep with ``fine_enable`` at 1 and
       one at 0.
   * - ``fine_sampler_coincidence``
     - 3,000 pulses with ideal phases and 3,000 each with the offsets
       (+300, -500, +150) and (-700, +450, -250) ps. Each rising and each
       falling edge is aimed at a sampling instant (phase 0 included) or 1 ps
       before or after it, and ``fine_enable`` toggles at random cycles. At
       least 50 rising edges exactly on each of the four sampling instants
       must show in the outputs which way the sample went.
   * - ``fine_sampler_reset``
     - 3,000 synchronous resets of 1 to 4 cycles, each with one edge in the
       cycle before, in the reset, in its last cycle, in the first cycle
       after it or in the cycle after that, at a random or aimed offset, with
       ``fine_enable`` toggled at some of them. More than 300 edges each must
       fall in the last reset cycle and in the first cycle after reset.

Each configuration prints one line with the edges checked, the count of each
q, the coincidences at each sample with how often the sample took the edge
and how often it missed it, and the cycles in which q differs from what
ideal phases would give. A mismatch is reported with the cycle, the phase
instants and the ``disc`` changes of the window, the samples, the expected
pairs and the pair seen.

Fine-time tile tests
--------------------

The fine-time tile tests run on the 2 x 2 tile with 8 channels a chip
(``tile_2x2_8``). Every chip's ``clk_phase`` comes from its own DLL model,
whose phases are ideal unless a test moves, stops or never starts them. With
fine time off the chips do not use the phases, so every other tile test runs
with ideal phases unchanged.

The reference model takes each discriminator edge at its time in
picoseconds after its clock edge and compares it with the phase edges that
the chip's DLL model makes. A sample is high when the edge comes before its
instant. An edge in the same time step as a phase edge races the sampling
flop, so the model accepts either value of that sample, and the hit may then
carry either of two adjacent fine times. The window is 0 ps: an edge one
picosecond away from an instant has one correct fine time. The bench never
places an edge on a ``clk`` edge, so the coarse stamp is always exact. A
phase that is stopped or never started holds a sample that the model does
not know, so it accepts every fine time that some value of that sample
gives, while stamps, channels, codes and the number of hits are checked
exactly.

The model keeps ``MODE.fine`` as written and puts it into force at each
sync load, from the value held three cycles before the earliest load edge.
A write whose reply could come after that cycle makes the format of the
new epoch unknown, and the test fails. A hit takes the format in force in
the cycle its stamp comes from, a cross-triggered hit the smallest fine time
of the enabled channels' edges in the window of the edge that fanned out, a
forced hit 0 and an injected hit ``INJ_CODE.fine``. The controller side of
the model reads each hit packet in the format of its epoch, switching at
each sync marker. It checks that the stamps, then the fine times, then the
channels of a merge group never go back, that a continuation sample follows
its hit with the same channel, stamp and fine time, and that a trigger
summary counts hits. The write reply and every read of ``MODE`` must show
``fine_active`` as the model has it in force.

Tests with the cross, periodic or injection source enable only the chip's
8 channels, because those sources start every enabled channel and the model
counts all 64 ``CH_ENABLE`` bits.

The model counts a hit for ``FINE_COUNT``\ *q* when its channel takes its
own edge through the self source with fine time in force and the channel is
selected by ``FINE_SELECT``. Where the fine time may go either way, the count
has a lower and an upper bound.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - stimulus and what it checks
   * - ``tile_fine_stream``
     - Streaming readout with fine time on, single-sample hits on chips 0
       and 2 and four-sample hits on chips 1 and 3. Random hits, then equal
       stamps on every channel with the bins taken in turn, then equal
       stamps with three channels sharing each bin. Every chip must send
       hits of all four fine times.
   * - ``tile_fine_mode_switch``
     - ``MODE.fine`` set and cleared in streaming readout, set and cleared
       in triggered readout and set in combined readout, with one to four
       samples by chip. ``HORIZON`` is 2000 and ``LATENCY`` 2048, so the
       last hits before each write are still in the merge or the hit buffer
       when it is executed and when the sync loads. In triggered and
       combined readout ``MODE`` is read between the write and the sync.
   * - ``tile_fine_stopped_phase``
     - Fine time on with chip 1's phase 2 never started, chip 2's phase 1
       stopped high and chip 3's phase 3 stopped low, self and cross
       sources on.
   * - ``tile_fine_inject_order``
     - Chip *k* injects fine time *k* on channels 0 to 3 in a cycle in which
       channel 0 has its own edge in a later bin, channel 1 in an earlier
       one (the next round shifts both) and channel 3 in the same bin.
       Channel 2 takes the fan-out. The stream must stay in order of stamp,
       fine time and channel.
   * - ``tile_fine_code_density``
     - Self, cross, periodic forced (``PERIOD`` 8192, on for one or two
       firings a round), injected (fine time 2) and, on chip 3,
       two-sample hits together, chips 0 and 2 counting every channel and
       chips 1 and 3 one channel. Each round adds eight own edges on one
       channel per chip, one bin after another. ``MODE`` writes are closed
       by a ``TIME`` read on the same path, which bounds the cycle of the
       write for the model's periodic firings. The selection is changed
       and the counts must be kept, then cleared and read as 0, and counted
       again with the selections swapped. A last round with the cross
       source alone must leave every count unchanged.
   * - ``tile_fine_triggered``
     - Triggered and combined readout with four-sample hits and fine time
       put into force by a sync, the readout phases of ``tile_triggered``.
       Their ``MODE`` writes clear ``MODE.fine``, which changes nothing
       without a sync, and the last read must show the written 0 with
       ``fine_active`` at 1.
   * - ``tile_fine_wrap``
     - Fine time on across the 2^32 wrap, across the 2^24 marker 0C000000
       and across a sync loaded while hits of the old epoch in every bin
       wait in the FIFOs (``HORIZON`` 2000), whose new time base jumps back
       across the wrap. Hits one tick before, on and one tick after each
       multiple. The model checks the stream at quarter-tick resolution
       with stamps rebuilt from the markers, the marker's place, every bin
       on both sides, the eight old-epoch hits a chip sends before the sync
       marker, and the error reports. ``FINE_COUNT`` registers are read
       only, so a write of FFFFFFF0 must change nothing.
   * - ``tile_fine_sync_2x2``
     - After the sync, eight edges, each at one instant on every chip,
       one bin after another. Every chip must send the same eight stamps
       and fine times.

Fine time in the channel, merge and matcher benches
---------------------------------------------------

The unit benches of the channel controller, the merge and the matcher each
have one fine-time test. Their reference models are written from the
specification, so every expected q, order and packet kind comes from its
rules and never from the RTL. The older tests of these benches run as
before with fine time off, and now also check that q and the fine bit stay
0 in every entry and record.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - stimulus and what it checks
   * - ``merge_fine``
     - The channel models write heads with the fine bit and a random q, and
       the hits of one stamp on one channel in q order. Twelve times every
       channel gets a hit on the same stamp, and 16 times a channel with
       three older entries 8 cycles apart gets two hits of one stamp, the
       first with q > 0 into the last free entry and the second into a new
       drop run, which is the specification's exception. Random hits never
       fill a FIFO in this test, so these are its only drop runs. Two syncs switch
       the hits to the format without fine time and back, and the second
       lands 1,000 ticks before a time marker that meets fine hits on the
       stamps around it. Every record must be its channel's next one, with
       q and the fine bit in bits 11:9 of a hit record. The order must be
       (epoch, stamp, q, channel) over all 64 channels, where the older
       tests check the channel order of equal stamps within a group of
       eight only. A run takes q 0 and leaves right after the entry ahead
       of it.
   * - ``matcher_fine``
     - Hit records of one to four samples, 70% with the fine bit and a
       random q and the rest without, in triggered, combined and streaming
       readout with random triggers and channel runs. Only sample 0 of a
       tagged fine hit may leave tagged. Its later samples leave untagged
       with their sample index and bits 11:8 of the body at 0, while a
       tagged hit without fine time is tagged on every sample. Every hit
       event must carry the record's fine bit on ``m_evt_fine`` and its q
       on ``m_evt_q``, and a summary must count hits, not packets.
   * - ``channel_fine``
     - The phases come from the DLL model, each moved by a random offset of
       up to 600 ps at every configuration change of the test. The bench
       records every rising edge of ``clk`` and of each phase, and the
       instant of every discriminator edge, and takes the expected q of an
       own edge from those instants. An edge in the same time step as a
       phase 1 to 3 instant may give either neighbouring q, and the value
       on ``edge_q`` in the cycle of ``edge_seen`` decides which one the
       entry, the fan-out and ``fine_event_q`` must then carry. Of the edges
       not aimed at a bin, 15% are aimed at such an instant or 1 ps beside
       it. Half of all edges are driven with a nonblocking write, so that
       both outcomes occur.
       Fine time in force switches at a third of the syncs. A cross
       trigger carries a random q for another channel's edge, or the
       smaller of that and the channel's own q when its own edge fans out.
       A periodic hit must have q 0. An injection carries a random
       ``INJ_CODE.fine`` (0 without fine time) and waits by (stamp, q).
       Aimed pairs put an injection and an own edge of a chosen q in the
       same cycle, which covers the specification's example of an
       injection with fine time 1 and an edge at 2/4. ``fine_event`` must
       pulse once, with the hit's q, for every self-started hit stamped
       with fine time, at most 2 cycles after the start.

The channel bench drives the fine-time inputs as the channel array would:
``edge_fine`` and ``cross_fine`` with the value in force in the cycle of
their stamps, ``force_fine`` with the firing cycle's, and ``inject_fine``
and ``inject_q`` held with the injection's stamp. The bench runs at a clock
period of 16 ns and keeps discriminator edges 400 ps away from every
``clk`` edge, so the coincidence pair ``t(n) + 3/4`` and ``t(n + 1) + 0/4``
is left to the sampler bench.

Each of the three tests was also run on a copy of the RTL with one deliberate
test bug, and each failed by its own checks before a bound checker stopped
the run: ``merge_fine`` with q left out of one side of a two-input compare
of the merge, ``matcher_fine`` with every sample of a tagged fine hit
tagged, and ``channel_fine`` once with an injection written ahead of every
sequence of its stamp and once with ``fine_event`` raised for cross starts
too.

Delta-coded stamps
------------------

Delta coding is tested at three levels. The packet builder is checked cycle
by cycle, because the specification gives its pair rule exactly, while the
tile tests accept a record either single or in a pair and check the rules
that must always hold.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - tests
     - what they check
   * - ``builder_*`` (``builder_tb``)
     - A model of the builder written from the specification predicts, in
       every cycle and under the back-pressure it observes, which records
       leave single and which in pairs, and every packet's 64 bits. A
       separate decoder turns the packets back into records. The tests
       cover the specification's example packets, deltas of 0, 127 and 128
       in both units, the sample-index rule, times that wrap, 31 records
       in 16 hit packets behind a held output, the bound of 15 pairs and
       its reset by a tagged single, every reference cut at every position
       of the stage and the lane, ``MODE.delta`` written while records
       wait, summaries, replies and error reports in between, release
       behaviour with delta coding off, and long random runs.
   * - ``builder_design_pairs``
     - The designer's bench: the example packets, 31 records in 16 packets,
       tagged records, deltas 127 and 128, the sample index, fine time,
       reference cuts, the report limit and a random run against its own
       cycle model.
   * - ``router_loss_*`` (``router_tb``)
     - The router bench's scoreboard predicts every loss marker and its
       place in the upstream stream: every kind of drop, several losses in
       a row, losses at a full FIFO, a lost start-of-packet, lock loss,
       soft link resets with exact counts, route changes, saturation,
       ``MODE.delta`` off, and 150,000 cycles of random drops on three
       ports with every marker between the right packets.
   * - ``router_design_marker_*``, ``link_design_sop_lost``
     - The designer's benches: each kind of drop with hand-written expected
       streams, and the receiver's count of lost start-of-packets for a
       start code turned into a data character, a code error or IDLE.
   * - ``tile_delta_*`` (2 x 2 tile, 8 channels a chip)
     - The controller model decodes pairs by the specification and discards
       delta-coded entries behind a loss marker until each chip's next
       single packet, and every record it keeps must have its true time.
       ``tile_delta_stream`` holds the root so that records queue, then
       releases it; ``tile_delta_combined`` covers design review finding D1;
       ``tile_delta_fine`` pairs in quarter ticks and a mode switch at a
       sync; ``tile_delta_loss``, ``tile_delta_port_reset`` and
       ``tile_delta_failover`` cover finding D2; ``tile_delta_wrap`` the
       2^24 time marker, the 2^32 wrap and a sync with pairs waiting.

Lowest matching trigger ID
--------------------------

A hit that several triggers match leaves tagged with the lowest matching ID,
counted mod 128 from the ID of the oldest accepted trigger whose
``T + POST`` is not older than the hit. The slot is the ID mod 8, so the ring
order of slots gives the same tag only while the live IDs lie within eight of
each other. The matcher bench and the tile model rank each matching trigger
by its ID distance mod 128 from that oldest live trigger, and a summary
counts the hits tagged with its own trigger.

The directed cases share one shape, with ``LATENCY`` 1000 and ``PRE`` =
``POST`` = 200. Four hits come at tile times *h* to *h* + 10. Then TRIG *a*
arrives with T = *h* + 300, so its window misses the hits while it is still
live for them, followed by *a* + 6 with T = *h* + 100 and *a* + 9 with
T = *h* + 150, whose windows both hold the hits. Every hit must leave tagged
with the slot of *a* + 6 and with multi-match set, the summary of *a* + 6
must count all four and the other summaries none. Ring order of slots from
the slot of *a* would pick *a* + 9 (slot *a* + 1).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - stimulus and what it checks
   * - ``matcher_lowest_id``
     - The case with a random *a*, with *a* = 120 (IDs 120, 126 and 1), and
       with *a* + 9 accepted before *a* + 6. In the last one the TRIGs are
       *a*, *a* + 9, *a* + 72, which finds the slot of *a* busy, and
       *a* + 134, which is *a* + 6 a turn of the ID ring later. Each case runs
       in triggered and in combined readout with the TRIGs 100 cycles apart.
       The bench model checks every event, and the test compares the tags,
       flags and summary counts with the values above.
   * - ``matcher_spread``
     - Random hits and TRIGs in triggered and combined readout, half of the
       TRIGs skipping up to 12 IDs. Each TRIG arrives a fixed time after it
       is drawn and its age is drawn over all of L, so the trigger times
       come in random order and the oldest live trigger often misses a hit
       that later ones match. Checked by the bench model, and the run must
       reach live IDs more than eight apart, tagged hits where slot order
       and ID order differ and tagged hits counted past ID 127.
   * - ``tile_tags_lowest_id``
     - On ``tile_1x1``, the case with *a* = 120 in triggered readout and
       with *a* = 2 in combined readout, then the turn of the ID ring with
       *a* = 12 in triggered readout. The TRIGs go out 200 cycles apart, the
       time of one field group on the controller's link, and the model takes
       the ages at the root as exact. Every phase is compared with the tile
       model, the tags, flags and counts are checked as above, and the
       trigger counters are read at the end.
