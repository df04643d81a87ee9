Test plan
=========

The chip is checked by self-checking testbenches at two levels. A unit bench
drives one unit against models of its neighbours. The tile benches join
2 x 2 or 4 x 4 chips by link models under one controller and compare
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
stays in the plan with its reason and is listed among the known issues. A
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
       ``tile_modes_drops`` (channel runs), ``tile_failover`` (flush
       marker), every tile test (replies, commands, error reports); buffer
       runs only in ``make throughput-target`` (excluded below)
   * - each error class
     - ``cg_error_class.class_code``: the 16 classes of the error reports a
       chip makes
     - ``tile_modes_drops`` (CONV_TIMEOUT, LATE_DONE, CHANNEL_DROP),
       ``tile_buffer_full``
       (BUFFER_DROP), ``tile_ports_counters`` (PACKET_CRC, FIELD_CRC,
       PACKET_ABORT), ``tile_hop_loop`` (HOP_KILL), ``tile_failover``
       (CODE, LOCK_LOST), ``tile_resets_link`` (FAILOVER),
       ``tile_buffer_stale`` (STALE_EPOCH), ``tile_ports_prbs`` (PRBS),
       ``tile_modes_counters`` (TRIGGER)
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
   * - counter wrap inside a trigger window
     - ``c_trigger_window_spans_wrap``
     - ``tile_time_wrap``, ``matcher_wrap``
   * - sync with hits pending
     - ``c_sync_with_channel_hits`` (hits in the channel FIFOs at the
       load), ``c_sync_with_buffered_hits`` (records in the hit buffer)
     - ``tile_time_wrap`` (its first phase), ``tile_sync_pending``
   * - receive-phase re-pick between probe and sync
     - ``c_repick_between_probe_and_sync``
     - ``tile_repick_relock``, ``tile_probe_step``
   * - trigger exactly L ticks after its stamp
     - ``c_trigger_age_equals_latency``
     - ``tile_modes_exact_latency``, ``matcher_exact_L``
   * - time or sync marker next to a pending hit-buffer run: the run
       written ahead of the marker, discarded with one entry free, and kept
       pending while the marker is dropped with none free
     - ``cg_error_class.class_code.run_saturated``,
       ``cg_error_class.class_code.buffer_drop``
     - ``tile_markers_full``
   * - channel drop run in a stale epoch, in triggered and combined readout
     - ``cg_error_class.class_code.stale_epoch``
     - ``tile_markers_stale``
   * - tile time reaching 2^24 from reset without a sync
     - ``cg_packet_type.packet.time_marker`` (no point of its own)
     - ``tile_markers_reset``, registered only with ``TILE_TARGETS=1``
       because it runs about 16.8 million cycles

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
move.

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

A sync meets hits in the channel FIFOs only if the root loads it within
``HORIZON`` of their edges. The root loads a sync 200 to 400 cycles after
its commit, and an edge after the commit has no tile time the model can
predict, so ``tile_time_wrap`` raises ``HORIZON`` to 1000 for its first
phase and puts the edges in the 40 cycles before the commit.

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

These points are in the plan but no test of ``make coverage`` reaches them.
They are excluded in ``dv/cover/plan.tsv`` with the same reasons, and the
summary flags an excluded point that a test does reach.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - cover point
     - reason
   * - ``cg_packet_type.packet.buffer_drop_run``
     - The hit buffer overflows only in ``tile_buffer_full``, which runs in
       triggered readout, where drop runs are counted in summaries and not
       sent (interface specification, Readout modes). The throughput target
       (``make throughput-target``, outside ``make coverage``) sends buffer
       runs from the root and deepest chips and checks them against the
       model.
   * - ``cg_error_class.class_code.fifo_overflow``
     - Flow control prevents a queue overflow in normal operation (interface
       specification, Router, Queues), and no tile test forces one. Only a
       chip's own reports count, and the router tests that count
       ``FIFO_OVERFLOW`` build no chip.
   * - ``cg_error_class.class_code.run_saturated``
     - A drop run saturates only at 1023 hits or a span of 2^17 - 1 ticks,
       or when a marker meets a pending buffer run with one entry free
       (interface specification, Channel FIFO and drop runs, and Hit
       buffer). Only the throughput target (``make throughput-target``,
       outside ``make coverage``) gets there.
