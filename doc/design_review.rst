Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan. Each of rows 1 to 19 is a case they worked
through that broke the plan, the fix now in the design, and the test or run
that covers it. A second review of the plan added rows 14 to 19. Rows 20 to
27 are faults found in the design after the RTL was written, in the same
form. Rows 28 to 36 are faults found before the release in the
specification's controller procedures and cases that no tile test had
reached. Rows 37 and 38 are faults of the link layer's flow control. "Not yet" means
the covering test does not exist yet, and Known issues lists it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Trigger IDs counted locally drift apart between chips after one TRIG
       with a bad field, a data character flipped into the TRIG code, or a
       route change that shows a chip one TRIG twice or not at all. Every
       later tag and summary of that subtree names the wrong trigger.
     - high
     - The TRIG field carries a 7-bit ID under its CRC. A bad group has no
       effect, a repeated ID is ignored and skipped IDs produce missed
       summaries. SYNC carries a 7-bit sequence number the same way, and
       both are taken from any failover-mask port, first copy winning.
     - ``timing_design_smoke`` (duplicate and skipped IDs), ``matcher_random`` (missed summaries). ``tile_trig_route`` (three flipped TRIG fields and a route change on the 2 x 2 tile).
   * - 2
     - A sync held back until the previous epoch drains leaves one chip in
       the old time base for thousands of ticks while its neighbours have
       loaded, and the 16-bit residence count can wrap during the wait.
     - high
     - A sync is applied at once. Epochs have two bits, the merge releases
       older epochs first, and the matcher converts older-epoch records by
       a running sum of the Δs of the syncs whose markers have not passed
       it, so any number of syncs can be pending.
     - ``merge_markers``, ``matcher_sync``, ``matcher_stale``, ``tile_sync_pending`` (hits pending across two close syncs on the 2 x 2 tile).
   * - 3
     - A channel drop run ordered by its last stamp is decided after a
       trigger whose window held some of its hits has retired, so that
       summary misses them.
     - high
     - Runs are ordered by their first stamp and decided when their last
       stamp is decidable. A trigger retires only when the decided time,
       which includes the oldest undecided record, passes T + POST.
     - ``matcher_dropruns``, ``review_drop_run_room``. ``tile_modes_drops`` (four-sample hits and channel drop runs on the 2 x 2 tile).
   * - 4
     - A drift counter cleared when a probe completes loses a picker move
       made between the reply's arrival and its field check, so every later
       sync is one tick off.
     - high
     - The drift counter is never cleared by a probe. It is latched at the
       reply's arrival edge, and the effective delay is taken at every SYNC
       and TRIG arrival edge.
     - ``link_drift``, ``review_probe_repick``, ``timing_design_smoke``, ``tile_probe_step`` (delay steps around a probe and a sync on the 2 x 2 tile).
   * - 5
     - Failover, or switching back when the old port relocks, sends new
       packets on a short path while older ones still wait on the old path,
       so the controller sees one source out of order.
     - high
     - Failover enters hold, reports on the new port and sends a flush
       marker on the old port. Only the controller clears hold. The upstream
       choice is sticky.
     - ``router_failover``, ``router_model_cex_1`` to ``router_model_cex_6`` and the route protocol model (``make model``).
   * - 6
     - A time marker emitted when the horizon crosses k x 2^24 overtakes
       older records still in the merge, so their rebuilt stamps are 2^24
       ticks late.
     - high
     - Markers are inputs of the merge's top level with their own stamps,
       gated by the horizon, and win ties against records of their stamp.
     - ``merge_markers``. ``tile_modes_stream``, ``tile_modes_cross_only`` (cross-trigger bursts through the chip's ports).
   * - 7
     - Retirement tied to reading records never happens on a quiet chip, so
       triggers fill the table. Tied to time alone, a stalled matcher retires
       triggers before their hits are read.
     - high
     - The decided time is the oldest of now - L - PRE - G, the oldest
       undecided record and the merge's low-water mark.
     - ``matcher_quiet``, ``matcher_held``.
   * - 8
     - SYNC and TRIG outrank XOFF, so seven back-to-back TRIGs delay XOFF
       past the two spare FIFO slots. A single flipped XOFF is repeated only
       after 128 characters.
     - high
     - Every field group carries the flow-control bit, and the state is sent
       again for every start-of-packet that arrives at or above the
       threshold.
     - ``link_xoff`` (seven TRIG groups, flipped XOFF). The chip-level check of the overflow counter is not yet written.
   * - 9
     - A 4-bit hop count with a 15-hop limit drops packets of the far chips
       of a 10 x 10 tile (18 hops) and more after a failover detour.
     - high
     - The packet kind moved into the start-of-packet code, covered by the
       CRC as virtual bits, so the hop count has 5 bits.
     - ``router_hop_kill``. A route longer than 15 hops is not yet run.
   * - 10
     - A horizon computed from the conversion times alone misses the stamp
       offset, the start and restart cycles and the FIFO write, so a hit
       that ends at the timeout arrives after a newer one has left.
     - high
     - The horizon is a deadline enforced by the channel, which aborts a
       conversion that would end later than stamp + HORIZON - 3.
     - ``channel_design_smoke`` (deadline aborts, with the deadline assertion at every FIFO write), ``merge_random``.
   * - 11
     - With one FIFO entry per sample, a four-sample hit fills a channel
       FIFO and the 1,800-hit burst is not lossless.
     - high
     - An entry holds one hit with up to four codes, and the merge emits
       one record per sample.
     - ``merge_backlog`` (one record per cycle). ``tile_burst_root_22`` to ``tile_burst_deepest_31`` (``make burst-target``, ten seeds at two places, the burst shape of the interface specification into the root and the deepest chip).
   * - 12
     - A full hit buffer folds time and sync markers into its drop run, so
       markers are lost.
     - high
     - The buffer stops taking hits with four entries left, kept for markers
       and its run.
     - ``buffer_design_smoke``, ``buffer_fold_run``.
   * - 13
     - Bootstrapping a 2 x 10 tile for each of 50 alignment draws costs
       about half a million tile cycles a draw, too slow for CI.
     - medium
     - The tile is bootstrapped once, and each draw changes delays and
       phases, probes, syncs and checks.
     - ``tile_align`` bootstraps once and changes delays and phases per draw. The 50-draw runs on 4 x 4 and 2 x 10 tiles (``tile_align_4x4``, ``tile_align_2x10``) measure their own wall time.
   * - 14
     - After a picker re-pick, a second probe halves a round trip that
       contains the drift once, and every chip below runs one tick off. If
       the far end also moved, nothing is flagged.
     - high
     - PROBE_REPLY carries the far receiver's drift. The prober subtracts
       both drifts from the round trip before halving and adds its own drift
       back at every use.
     - ``review_probe_repick``.
   * - 15
     - The command queue had no flow control. Ten reads sent back to back to
       a saturated root overflow its two-packet queue and are lost.
     - high
     - Command queues hold four packets and set XOFF at two. XON needs room
       in both the command queue and the data FIFO.
     - ``review_cmd_queue_flow``, ``router_fifo_threshold``, ``router_commands``.
   * - 16
     - In combined mode an unmatched hit was indistinguishable from a hit
       tagged with ID 0, so tags disagreed with summaries.
     - high
     - A third start-of-packet code marks tagged hits. The kind covered by
       the CRC has two bits.
     - ``review_combined_untagged``.
   * - 17
     - PRBS mode or a soft link reset on the controller's own link cut the
       tile off until a tile reset, because the command that ends it cannot
       arrive.
     - high
     - The soft link reset is a self-clearing 64-cycle pulse, and test
       modes return to normal after ``PORT_TEST_TIME``.
     - ``review_test_mode_timeout`` (at the configuration unit).
   * - 18
     - After one channel overflow, drop runs took every freed entry, so no
       further hit was ever recorded while hits continued.
     - high
     - A channel writes its run only when two entries are free, and the hit
       buffer only when ``RUN_ROOM`` entries are free. Until then new drops
       join the run.
     - ``review_drop_run_room``, ``review_buffer_reserve``.
   * - 19
     - A chip with two possible parents either executes every flooded
       command twice or, after failover, refuses the command that clears
       hold.
     - high
     - The command-enable bit moves with the upstream port in hardware, so
       software enables only the current upstream port.
     - ``review_cmd_enable_move``, ``router_failover``.
   * - 20
     - A packet that the link transmitter had already taken into its holding
       register, waiting for XON or behind a K-group, stayed bound to the old
       port at a failover. Later packets of its source overtook it on the new
       port, or it was lost with the dead line.
     - high
     - The transmitter has no holding register and takes a packet only in
       the cycle it chooses its start-of-packet, so a packet is bound to a
       port only when it starts on the line. A waiting packet goes to the new
       port ahead of every later packet of its source.
     - ``router_design_failover_link`` (the router with the real transmitters, a packet waiting for XON and one behind K-groups at the failover), ``router_model_cex_6``, ``tile_failover`` (a cut upstream link in mid-traffic and with the subtree saturating).
   * - 21
     - A second failover before the first flush marker had been sent
       replaced that marker, so the old parent got no marker, and a
       controller waiting for it waited for ever unless it read
       ``FIFO_LEVEL``.
     - high
     - Every port has its own flush marker slot, filled by the failover that
       leaves it, and a port left twice keeps the newer marker. One
       ``FAILOVER`` report moves to the newest port and counts the failovers.
     - ``router_design_failover_link`` (four failovers in one hold, and markers dropped at the release). On the tile, ``tile_failover`` and ``tile_link_reset`` see one failover each; back-to-back failovers are not yet run on the tile.
   * - 22
     - Late, busy and missed summaries waited in a 16-entry queue while the
       output was held, so those beyond 16 were lost, and one TRIG that
       skipped IDs made up to 62 missed summaries at once.
     - high
     - The summaries are kept as one two-bit flag per trigger ID. A new
       trigger writes the flags of every ID it covers in one cycle, and
       waiting flags leave in ring order of ID, their order of arrival. Only
       a flag whose ID comes round again, 128 IDs later, is replaced.
     - ``matcher_design_flood`` (33 late or busy and 87 missed while held, a jump of 63 across the ID wrap), ``matcher_design_round`` (IDs that come round). Unit level only.
   * - 23
     - While a chip was held, replies waited in the two-entry reply queue.
       Any command other than the releasing write could fill it and stall
       configuration, and then the releasing write was never taken and the
       chip stayed held.
     - high
     - A held chip takes every command. Up to four held commands are
       executed and their replies wait, later ones are refused and counted
       in ``HOLD_REFUSED``, and the releasing write is always executed, its
       reply leaving ahead of the held replies.
     - ``config_design_hold`` (unit level, with a model of the router's hold), ``tile_route_hold_commands`` (eight commands to a held chip in mid-traffic on the 2 x 2 tile).
   * - 24
     - After a relock or a soft link reset, one new probe did not restore
       exact alignment, because the two ends' drift counters no longer
       counted from a common starting point. Every sync through that link
       was off by the picker moves that went uncounted.
     - high
     - A port is stale (``DELAY.stale``) from going down until it takes a
       PROBE_REPLY, and sends the flag in bit 15 of the turnaround. A stale
       end takes the far end's drift count as its own, and a port with a
       good delay ignores a stale far end's reply, so one probe from each
       stale end restores alignment when both directions have equal delay.
     - ``timing_design_stale`` (unit level, relock and soft link reset of the own end and a stale far end's reply to a good port). ``tile_repick_relock`` (a relock, one probe and a sync, 0 ticks on every chip) and ``tile_link_reset`` (a soft link reset of both ends, probes from both ends) and ``tile_route_stale_probe`` (a relock of the controller's link from either end, one probe, 0 ticks) on the 2 x 2 tile.
   * - 25
     - The router tests of the route model's counterexamples 3 and 6 expected
       rules that the specification did not state. Test 3 counted a data
       packet arriving on the upstream port as ``HOP_KILL``, and test 6
       expected the packet waiting at a failover right after the release
       reply. Both failed against the design.
     - medium
     - The specification now decides both. A data packet on the upstream
       port is dropped without a count, because ``HOP_KILL`` counts only the
       hop limit. A packet that had not started on the line at a failover
       leaves on the new port ahead of every later packet of its source and
       may come before the release reply, so the controller does not rely
       on reply-first after a failover. Both tests now expect these rules.
     - ``router_model_cex_3``, ``router_model_cex_6``.
   * - 26
     - A soft link reset restarted the transmitter's bit grid at its release,
       so the grid moved by the reset's start modulo 4 cycles. The far
       receiver, which stays locked, followed with picker moves that its
       drift counter counted, and the link's delay as measured before the
       reset was then off by up to three cycles until the next probe.
     - medium
     - The serializer starts a bit where the residence counter steps to 1
       modulo 4. Only the chip reset clears that counter, so a soft link
       reset and a mode change keep the grid. The first character after any
       reset is an IDLE.
     - ``link_design_reset_grid`` (a soft reset at each residue, inside a
       packet and on an idle line, far drift unchanged), ``link_reset`` and
       ``link_grid`` (the link bench).
   * - 27
     - After a loopback or PRBS test mode the transmitter sent no XON or
       XOFF until 127 more characters had passed, because characters of a
       test mode did not count toward the refresh. A far end that had
       changed its view of our state during the test kept it that long.
     - low
     - Characters of a test mode count toward the refresh, so a XON or XOFF
       is the first character in normal mode after a test mode of 127
       characters or more.
     - ``link_prbs``, ``link_loopback``.
   * - 28
     - A far end that ignores XOFF, such as a faulty neighbour, overflows a
       chip's data FIFO. Every far end on the tile obeys XOFF, so the drop at
       a full FIFO, its ``FIFO_OVERFLOW`` count and the chip's FIFO_OVERFLOW
       report had never been run with whole chips, and other sources' packets
       were never checked while a FIFO overflowed.
     - medium
     - No design change. The tile bench has a packet source that ignores
       XOFF on the last chip's free south port, and a test sends it into a
       blocked upstream path. It expects the chip to drop exactly the
       packets that the specification drops, to count and report them, and
       to lose nothing of the other sources, and the current design passes.
     - ``tile_queue_overflow`` (a burst of 40 packets while the controller
       holds XOFF, on the 2 x 2 tile with 8 channels a chip).
   * - 29
     - When only the line from a chip to its parent died, the chip's receiver
       stayed locked, so it never failed over and kept sending into the dead
       line until the controller moved it. The specification gave no way to
       bound that loss, and a packet started after the parent had lost lock
       was counted on neither chip.
     - medium
     - No hardware change. The controller acts on the parent's
       ``LOCK_LOST`` report: it sets hold on the chip without waiting for
       the reply, reads the parent's ``FIFO_LEVEL`` down to 0, moves the chip
       by a releasing ``ROUTE`` write sent through the parent, and only then
       opens the new parent's ``COMMAND_MASK``. The loss ends with the hold
       reply and is ``PKT_OUT`` of the chip's old upstream port minus
       ``PKT_IN`` of the parent's port (interface specification, Router,
       One-way link cut).
     - ``tile_cut_one_way`` (the line cut inside a packet while every chip
       streams, then another line cut while the chip is quiet, on the 2 x 2
       tile with 8 channels a chip).
   * - 30
     - The ordered route change opened the new parent's ``COMMAND_MASK``
       before the releasing write. The new parent then forwarded copies of
       the releasing write and of the held commands to the moved chip, and
       a copy that arrived after ``CMD_ENABLE`` had moved to its port was
       executed a second time. A held ``ACTION`` write could probe or clear
       counters twice.
     - high
     - The releasing write goes first and its reply is awaited. Then the
       old parent's ``COMMAND_MASK`` drops the chip, and only after that
       reply the new parent's takes it, so at most one neighbour forwards
       any command to a chip. After a failover the masks move in the same
       order before a release that does not move the chip. No RTL change.
     - ``tile_route_change``, ``tile_route_hold_commands``,
       ``tile_trig_route``, ``tile_failover`` (every reply of a route
       change counted, one held probe counted at the moved chip's
       transmitter). Run once with the test argument ``+old_route_order``,
       ``tile_route_change`` and ``tile_route_hold_commands`` fail on a
       second reply to the releasing write, and the held probe still left
       once. The command model (``make model``) checks the procedure with
       failovers at any moment, and fails on a scratch copy with the old
       order.
   * - 31
     - A channel drop run that reached a full hit buffer was said to join the
       pending buffer run, but neither what it adds to ``BUF_DROPS`` and the
       ``BUFFER_DROP`` events nor what happens with no run pending was
       given. Counting its hits there as well as in ``CH_DROPS`` would count
       them twice.
     - medium
     - The specification now takes a channel run like a hit at the buffer.
       Dropped, it opens or joins the pending run with its first stamp,
       last stamp and count, and adds one to ``BUF_DROPS`` and one
       ``BUFFER_DROP`` event.
     - ``tile_overflow_combined`` (exact, with a trigger window over the
       run's tail), ``tile_overflow_stream`` (with the output held).
   * - 32
     - A channel run of more than 1023 hits had its largest values given,
       but not when ``RUN_SATURATED`` is raised nor how often, so a run of
       1,100 hits could raise one event or 77.
     - low
     - A run saturates when a joining hit would take its count past 1023 or
       its span past ``2^17 - 1``. It raises one ``RUN_SATURATED`` event
       with the channel as source, and every hit is still counted in
       ``CH_DROPS``. The channel raised one event for every hit past 1023
       (73 for a run of 1,096 hits), so it now keeps a flag per run and
       raises the event once, as the hit buffer does.
     - ``tile_overflow_saturate`` (1,096 hits on one channel),
       ``channel_drops`` (one event per saturated run).
   * - 33
     - The same question for a buffer run, whose source field is 63.
     - low
     - A buffer run saturates as a channel run does and raises one
       ``RUN_SATURATED`` event with source 63, while ``BUF_DROPS`` keeps
       counting every hit.
     - ``tile_overflow_stream`` (a run at ``RUN_ROOM`` 2047 pending through
       the drain).
   * - 34
     - A time or sync marker that reaches the hit buffer while a buffer run
       is pending stopped the tile model, so the specified handling (run
       written ahead of the marker, run discarded with one entry free,
       marker dropped with none) was tested at no level with the whole
       chip. The specification did not say whether a dropped marker leaves
       the run pending or how it is counted.
     - medium
     - The specification now says that a dropped marker raises one
       ``BUFFER_DROP`` event and leaves the run pending, and that a
       discarded run raises one ``RUN_SATURATED`` event with source 63. The
       model carries markers through the buffer in merge order.
     - ``tile_markers_full`` (all three outcomes, with a sync marker and
       time markers, on the 2 x 2 tile with 8 channels).
   * - 35
     - A drop run left undecided in the oldest epoch at a fourth sync
       stopped the tile model, and the specification did not say whether
       its count still goes into a summary.
     - low
     - A drop run is moved into the current time base like a hit, however
       many syncs are pending. Where it is stale (its epoch differs from
       that of the sync markers counted before it), it counts once in
       ``STALE``, goes into no summary and is still sent in combined
       readout.
     - ``tile_markers_stale`` (a channel drop run, triggered and combined
       readout).
   * - 36
     - A chip that counts from reset to tile time 2^24 without a sync
       stopped the tile model, which also took tile time 0 at the fall of
       ``rst_n`` instead of the first cycle out of reset.
     - low
     - The model predicts the marker of every block from the first cycle
       out of reset, in epoch 0, which the specification now states.
     - ``tile_markers_reset``, only with ``TILE_TARGETS=1`` (about 16.8
       million cycles).
   * - 37
     - A parent kept the last flow-control state it had taken from a child.
       If that state was XOFF when the line from the child died, the parent
       never sent the child another packet, not even the two writes that
       move it, so the child stayed on the dead line for good.
     - high
     - The far-end state is XON in the cycle after the receiver loses lock or
       enters a soft link reset, and XON until the first XON, XOFF or good
       field group after a relock (row 38). Commands that then reach a full command
       queue are dropped and counted in ``FIFO_OVERFLOW``, and the controller
       sends the releasing write again when it gets no reply (interface
       specification, Router, One-way link cut).
     - ``tile_cut_queue`` (commands piled up in the child's command queue
       behind a downstream port in PRBS mode, then the line from the child
       to its parent cut, recovery by the specification's procedure and the
       loss counted exactly), ``link_unlock_xon`` (the return to XON at the
       link unit). The route models (``make model``) run the recovery and
       the failover with the return to XON, and a scratch copy of the cut
       model in which the parent keeps its state deadlocks.
   * - 38
     - With the far-end state at XON after a loss of lock, a chip whose only
       upstream line dropped for a few characters failed over to the same
       port as soon as it locked again and sent its flush marker and its
       FAILOVER report at once. With the parent's data FIFO at 7, the marker
       took the last slot and the report was dropped, so the controller saw
       a marker without a report and never cleared hold.
     - high
     - A flush marker whose old and new ports are the same clears hold by
       itself (interface specification, Router, Failover). Holding the
       transmitter at XOFF after a relock was tried and dropped, because it
       pauses every port for up to 128 characters after a soft link reset of
       the far end.
     - Not yet. No tile test fails a chip over onto its only port with the
       parent's FIFO at 7.

Fine time
---------

The fine-time plan was reviewed independently before its RTL was written,
against the requirements, the plan and the existing formats of the
specification. Rows F1 to F4 are the faults found, with the fix now in
the interface specification, and the tests that cover each.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - ``MODE.fine`` set while a hit waits in the merge or the hit buffer.
       The write reply leaves at once and the hit later in the old format,
       and the controller cannot tell the two formats apart. At *q* = 0 they
       are bit-identical, and a two-sample tagged hit without fine time reads
       as two fine-time hits while its summary counts one.
     - high
     - ``MODE.fine`` takes effect at the next sync load, with the new epoch,
       and the sync marker marks the change. ``MODE`` shows the written value
       and the value in force (``fine_active``). A hit's packets follow the
       format it was stamped with (interface specification, Fine-time mode).
     - ``tile_fine_mode_switch`` (``MODE.fine`` toggled both ways while
       one- and four-sample hits wait, in streaming and triggered readout,
       then a sync. Every packet must parse in its hit's format and every
       summary must match). ``config_design_fine`` checks the written and
       active bits at the register level.
   * - F2
     - The edge was to be found on the whole window. A phase stopped high
       then makes every low window a rising edge, so phantom hits fire every
       cycle, fan out through the cross trigger and flood the buffer.
     - high
     - The edge is found from phase 0 alone, as without fine time, and
       phases 1 to 3 give only *q*. A stopped, stuck or never-clocked phase
       can spoil *q* and nothing else (interface specification, Fine time).
     - ``fine_sampler_stopped``, ``fine_sampler_never_started``,
       ``fine_sampler_never_started_phase2``, ``fine_sampler_design_stopped``
       and ``fine_sampler_design_stopped_rotated`` (sampler benches) and
       ``tile_fine_stopped_phase``, each with a phase stopped high, stopped
       low and never started while fine time is on. Hits and stamps must
       equal those without fine time, with no extra hit and only *q*
       differing.
   * - F3
     - An injection at stamp *s* with fine time 0 on a channel whose own
       sequence (*s*, *q* = 2) is running waits behind it. The FIFO then
       holds (*s*, 2) before (*s*, 0), and the merge output goes back in
       *q*.
     - medium
     - Each channel FIFO stays in (stamp, *q*) order. An injection waits
       only for the sequences of its channel with an older or equal
       (stamp, *q*) (interface specification, Other trigger sources).
     - ``tile_fine_inject_order`` (injections with each fine value onto
       channels running self- and cross-triggered sequences of the same
       stamp, output order checked at quarter-tick resolution) and
       ``channel_fine`` (the channel FIFO order against the channel model).
   * - F4
     - Code-density counters fed by cross-triggered, forced and injected
       hits count *q* values that belong to another channel, are 0 by rule
       or are programmed, so the measured bin widths come out biased.
     - medium
     - The counters count only hits that the channel's own discriminator
       edge started through its self source, once per hit (interface
       specification, Code-density counters).
     - ``tile_fine_code_density`` (cross, forced and injected hits mixed
       in, counters compared with the model's count of own-edge hits by
       *q*) and ``config_design_fine`` (counter selection, reads and
       clear at the register level).

Delta-coded stamps
------------------

The plan for delta-coded stamps was reviewed independently before its RTL
was written, against the requirements, the plan and the specification of
release 1.0 and of fine time. Rows D1 and D2 are the faults found, with the
fix now in the interface specification, and the tests that cover each.

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 25 30

   * - #
     - failing case
     - severity
     - fix
     - test
   * - D1
     - The plan's link and packet sections still spoke of two start codes,
       so a tagged hit with fine time off could be read as SOP_HIT with the
       trigger ID in bits [10:8]. Its bits [9:8] would then read as a pair
       format, giving two phantom hits, a lost tagged hit and a broken
       reference.
     - high as read, not a fault of the specified design
     - Tagged hits leave under SOP_TAG, and bits [11:8] of every untagged
       hit are 0 in release 1.0, as the specification already said. The
       plan now says so as well (Delta-coded stamps, Pair packet).
     - ``tile_delta_combined``: combined readout with fine time off and
       delta coding on, two triggers of every value of ID[1:0] and hits of
       two and four samples. Every tagged record must parse as tagged with
       every ID[1:0] seen, no phantom entry may appear, and the summaries
       must match the model. ``builder_bound`` checks at the unit that
       tagged records never pair.
   * - D2
     - A pair lost to a line error at a parent R is reported by R's own
       error report, while the child's next pair is already in R's FIFO and
       leaves first. The controller decodes that pair against the wrong
       reference and cannot tell. The same holds for two losses within the
       report limit, a soft reset of R's port and a failover.
     - high
     - With ``MODE.delta`` on, a port that drops a packet bound upstream
       writes a loss marker into its data FIFO at the place of the loss,
       never rate-limited, added to an unread marker, or written ahead of
       the next stored packet when no slot is free. A chip's own failover,
       route change or upstream port reset leaves its next hit record
       without a reference (Loss markers, Hit stream and reference).
     - ``tile_delta_loss`` (bit flips in the child's pair packets on the
       line into its parent, one loss and two losses four packet times
       apart), ``tile_delta_port_reset`` (a soft reset of the parent's port
       with pairs in flight) and ``tile_delta_failover``. The controller
       model discards delta-coded entries behind a marker until each chip's
       next single packet, and every entry it keeps must have its true
       time. At the unit, ``router_loss_order`` checks that every marker
       arrives exactly between the packets before and after its loss, and
       the ``router_loss_*`` and ``router_design_marker_*`` tests check each
       kind of drop.
