Known issues
============

Each open item of the chip and its verification is listed here with its
reason, from missed targets and features not yet built to the cases that no
test reaches.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - item
     - reason
   * - Two upstream links, waveform sampling and triplicated configuration
       are not built.
     - They are later work. Fine time and delta-coded stamps are the parts
       of it in this tree.
   * - CI used 16,116 s of processor time and 2,211 s of wall clock on
       eight cores (``.ci/run``), over the budgets of 10,000 s and
       30 minutes.
     - Tests and coverage took 13,107 s, mutants 2,279 s and the proofs
       698 s. The suite and the RTL are those of the last measurement
       (12,199 s and 1,684 s), which this machine ran about 30 % slower.
       No reduction of the suite was tried.
   * - CI on two cores was not measured to its end, and not at all on the
       current suite. At 16,116 s of processor time it would take about
       134 minutes on two cores with nothing lost to waiting, over the
       limit of 120 minutes. The tests and coverage of an earlier suite passed in
       4,036 s (67 minutes), and the mutant step stopped when the machine's
       disk filled.
     - Each mutant copy kept its built bench, about 230 MB a row. The
       script now deletes it after the row's run, and the later eight-core
       run passed every row.
   * - ``make pnr`` as one command has not been run to its end on the
       current tree.
     - Each of its twelve unit runs was made with ``make pnr-unit`` on the
       same layout inputs and checked by the current check, and the
       per-unit verdicts and ``make -j2 pnr`` were tried on small units. One
       run of ``make -j3 pnr`` was stopped after an hour to free the
       machine for CI.
   * - The whole chip has not been laid out, and the 22 cells of top-level
       glue between the units are in no layout.
     - At 64 channels it is far past 40,000 cells, so ``make pnr`` lays it
       out unit by unit, with the channel array, the merge and the
       configuration unit at 8, 16 and 8 channels. The glue is budgeted as
       one unit of depth in the port delays.
   * - The chip at 64 channels is timed only before layout, on an ideal clock
       with the library's wire-load estimates (``make synth``).
     - The whole chip has not been laid out.
   * - Paths between units are timed after layout only against the port
       budgets of the constraints.
     - Each unit is laid out alone and sees its neighbours only through
       those budgets, and 39 unit outputs are not driven from a flop
       (``make unit-ports``).
   * - The phase balance estimates every clock wire with one resistance,
       that of Metal2 to Metal5 in the kit's extraction rules, and balances
       the mean arrivals at the slow corner only. At the fast corner the
       phases reach their flops about 80 ps before ``clk`` (85.4 ps spread,
       ``make pnr-unit PNR_UNIT=nbk_channel_array``).
     - The clock trees of the channel array are routed on Metal2 and Metal3.
       A clock wire on TopMetal1 or TopMetal2 would be estimated too slow,
       and wire capacitance keeps the platform's figure.
   * - The layout check counts DRC violations from the detailed router,
       before fill cells are placed, and runs no DRC on the final database.
     - The requirement is no router DRC violation. One check of the final
       database of the link transmitter with the router's own DRC engine
       found none.
   * - The channel array laid out at 2 channels stops in clock-tree
       synthesis when hold repair reaches its buffer limit (RSZ-0060 after
       1,667 buffers).
     - ``make pnr`` lays it out at 8 channels, where it completes. The cause
       at 2 channels was not looked into.
   * - The constraints' lists of synchronizer first stages and sampling flops
       are found by instance name and also take in the tie cells named after
       those flops.
     - The exceptions on tie cells have no effect. The layout check finds
       the sampling flops from ``disc`` through the netlist and requires a
       max-delay path to each (32 at 8 channels, 256 in ``make synth``).
   * - The phase spread is known only for the channel array laid out alone
       at 8 channels, and the DLL's own phase error is not in the figure.
     - In the whole chip the tree of ``clk`` spans every unit, while the
       buffer chains are sized after CTS of the unit, on placement
       estimates with the extraction rules' wire resistance. The
       constraints give the phases no source latency.
   * - The worst setup path before layout is the phase-3 crossing into
       ``clk`` in every channel (+3.225 ns at the slow corner, ``make
       synth``), and the skew of the phase trees against ``clk`` comes out
       of that margin.
     - Timing is taken with ideal clocks, and the whole chip has not been
       laid out.
   * - ``make gl-sim`` runs one hit without and one with fine time
       (*q* = 2), then eight close hits with delta coding on (*q* of 0 to 3,
       pairs in quarter ticks), on the 8-channel netlist with zero delays.
       Triggers, probes, failover, forwarding, multi-sample hits, the
       code-density counters, pairs in ticks, reference cuts, the bound of
       15 pairs and loss markers are not run at gate level, and no timing is
       checked there.
     - These are tested on the RTL only. The netlist is simulated with
       ``-gno-specify``.
   * - At gate level the rule that a ``MODE.fine`` write takes effect at the
       first sync load four or more cycles later is checked only as off in
       the write's reply and on after the sync marker.
     - The gate-level test has one ``MODE.fine`` write and one sync.
   * - The target runs (``make align-target``, ``make throughput-target``,
       ``make burst-target`` and ``make route-target``) run with fine time
       off, and only the throughput run also with delta coding on.
     - Their tests set the modes of release 1.0. Fine time and delta coding
       are tested on the tile by their own tests in CI.
   * - An injection that fires while its channel still holds an earlier one
       replaces it, and the earlier injection writes no entry.
     - This takes two crossings of ``INJ_TIME`` within the wait, which only a
       sync that jumps back over ``INJ_TIME`` can cause.
   * - A late, busy or missed summary still waiting when its trigger ID
       comes round again, 128 IDs later, is lost.
     - The newer summary replaces it, as the interface specification
       (Window matching) states.
   * - A trigger summary, a reply or an error report can leave between two
       packets of one multi-sample hit.
     - The matcher and the packet builder never kept them apart. The
       specification of release 1.0 did not allow it and was amended
       (interface specification, Hit packet), with the RTL unchanged.
   * - The merge's low-water mark trails ``now - HORIZON`` by up to five
       cycles on a quiet chip. It is never newer than the true mark.
     - The bound at the top of the merge tree is the release key of the
       cycle in which its pair registers were loaded.
   * - The bound of *k* error reports in every 32 + *k* packets holds only
       while the chip's event stream stays backed up, and FAILOVER reports
       are not limited.
     - A pause in the matcher's offer lets a report out early.
   * - A packet that a chip starts toward its parent after the parent's
       receiver has lost lock is lost and not counted in the parent's
       ``ABORT``.
     - The parent never decodes it. The loss is ``PKT_OUT`` of the chip's
       old upstream port minus ``PKT_IN`` of the parent's port (interface
       specification, One-way link cut).
   * - A packet whose start-of-packet itself is cut gets no ``ABORT`` at the
       old parent. No test has produced this case.
     - The old parent never decodes it, which the specification's failover
       loss rule does not foresee.
   * - After a one-way cut the chip's command queue is not protected by flow
       control, and a command that finds it full is dropped and counted in
       ``FIFO_OVERFLOW``.
     - The far-end state returns to XON when a receiver loses lock
       (interface specification, Flow control and One-way link cut).
   * - After a relock a chip can start up to two packets into a far end whose
       queue filled while the line was down. A chip that fails over onto its
       only upstream port can lose its FAILOVER report this way, which no
       test reproduces (design review, row 38).
     - The far-end state stays XON until the far end's next flow-control
       state. Holding the transmitter at XOFF after a relock was built and
       dropped (Nobeoka-ROC design, One-way link cut).
   * - A reply that reaches a parent port still in PRBS mode is lost.
     - The packet path of a receiver in PRBS mode is idle, so a packet that
       arrives then is lost and counted (interface specification, Port
       modes).
   * - A releasing write that arrives while the reply of an earlier
       releasing write still waits replaces that reply, which is never sent.
     - The release reply has a register of its own. This needs a failover
       right after a release.
   * - Two soft link resets of one link within one lock window can make the
       far receiver lose lock at the reset values of ``LOCK_CFG``.
     - Each soft link reset costs the far receiver 3 to 5 code or disparity
       errors while the line is low.
   * - A K-group or a XON or XOFF due at the first character after a chip
       reset or a soft link reset waits one character.
     - That character is always an IDLE.
   * - The specification does not say how a command over the hop limit with
       no port or several ports to be forwarded on is counted, and
       broadcasts executed at the limit are not tested on the tile.
     - ``tile_hop_loop`` predicts ``HOP_KILL`` only for a command with
       exactly one port to be forwarded on, which is all the 2 x 2 loop has.
   * - An old parent that cannot be reached when its ``COMMAND_MASK`` is to
       be closed in an ordered route change is covered neither by the
       specification nor by the command model.
     - The procedure closes the old parent's mask before it opens the new
       parent's, so that at most one neighbour forwards any command to the
       chip (interface specification, Hold and ordered route change).
   * - A failover of the moved chip between the two ``COMMAND_MASK`` writes
       of a route change, and a TRIG or SYNC during the change, are not run
       on the tile.
     - The tile route tests make no failover or broadcast during the
       change. The command model (``make model``) checks the order with
       failovers at any moment.
   * - The PROBE count of the held ``ACTION`` write in the route tests has
       not been seen to fail.
     - In the two runs with the old order only the releasing write ran
       twice, because the held write's copy through the new parent arrived
       before ``CMD_ENABLE`` moved and was dropped.
   * - Back-to-back failovers are tested at unit level only
       (``router_design_failover_link``).
     - The tile tests make one failover at a time.
   * - Replies left from an earlier hold and a releasing reply replaced by a
       failover are tested at unit level only (``config_design_hold``).
     - ``tile_route_hold_commands`` tests one hold.
   * - The loss rule of a one-way cut is tested for cuts of the child-to-parent
       line only, on one seed and for a leaf chip, and after a failover with
       both lines cut it is not tested.
     - ``tile_cut_one_way`` uses a leaf chip, whose lost packets all have one
       source.
   * - ``tile_cut_one_way`` would fail on a packet that arrives whole despite
       the cut. This has not been seen.
     - It counts a packet as in progress when its first bit arrived before
       the cut.
   * - The ordering reason for the ``FIFO_LEVEL`` step of the one-way cut
       recovery is not exercised.
     - In both cuts of ``tile_cut_one_way`` the old parent's ``FIFO_LEVEL``
       reads 0 at the first read, because the ``LOCK_LOST`` report reaches
       the controller behind the child's packets.
   * - A dropped hold write and more than one dropped command after a
       one-way cut are not tested.
     - ``tile_cut_queue`` covers one case, with one releasing write dropped
       and sent again.
   * - ``tile_cut_queue`` fails when two queue events come within 100 cycles,
       and ``tile_failover`` and ``tile_failover_4x4`` fail when the flow
       state changed within two characters of the cut.
     - The tests cannot order such events and fail rather than guess.
       ``tile_cut_queue`` takes each start-of-packet as decoded 52 cycles
       after its arrival, the upper bound.
   * - The return to XON at a soft link reset is tested at unit level only
       with the receiver reset alone.
     - ``link_unlock_xon`` resets receiver B alone, while a soft link reset
       of a chip resets its transmitter and its receiver.
   * - A test mode that ends by itself is tested on the tile only
       (``tile_modes_port_test``), and a mode change that cuts a packet is not
       tested.
     - The link testbench cannot see ``PORT_TEST_TIME`` run out at the link
       unit's ports, and it changes port modes only while the receiving side
       is quiet.
   * - A data character within one character of a port mode change could be
       counted differently by the chip than by the port tests.
     - The tests take a port's PRBS window from its own transmitter, from the
       mode's first IDLE to the first character after it.
   * - One probe from the stale end restores exact alignment after a relock
       or soft link reset only if both directions of the link have equal
       delay and the picker does not move between the PROBE's arrival and the
       reply's. ``DELAY.asym`` may flag it.
     - The stale end takes the far end's drift count (Nobeoka-ROC design,
       Stale ports).
   * - A soft link reset, a picker move between PROBE and reply and a probe
       between two stale ends are not covered on the tile.
     - ``tile_route_stale_probe`` covers a relock of the controller's link
       only, with equal delays both ways, and the controller model has no soft
       link reset of its own end. The rule is tested at unit level
       (``timing_design_stale``).
   * - Loss of lock under bit flips, and the specification's realignment order,
       are exercised on the tile by one seed of ``tile_bitflips`` (6).
     - Only on that seed do two realignments put eight errors in one lock
       window.
   * - A written ``LOCK_CFG`` value, and a field of 0 acting as 1, are not
       exercised.
     - No test writes a ``LOCK_CFG`` value other than the reset value.
   * - The controller's own receiver model and the line monitors other than
       the controller-side one lock after two commas and lose lock only on a
       dead line.
     - Only the controller-side line monitor and the port tests' line
       watchers model lock as the specification states, with ``LOCK_CFG``
       as the test last wrote it.
   * - Where the specification is silent, the controller-side line monitor
       does not pass on the comma that completes lock or the character that
       loses it, drops a character still pending at the old alignment at a
       loss of lock, and counts every decoded character in the lock window.
     - The specification does not say how these characters are handled.
   * - Where decoding the whole code-group and decoding it sub-block by
       sub-block give different verdicts, the port tests compare only the
       sum of ``CODE_ERR`` and ``DISP_ERR``.
     - The two decodings split such an error differently between the two
       counters.
   * - Bit flips on the controller's own link are made only in bits a to d.
     - The tile bench makes them in the controller's transmitted code.
   * - ``tile_resets_link`` lengthens the line into a port during a soft link
       reset to up to 39 cycles, beyond the specification's 13, and does not
       check that the port decodes the far end's first character.
     - It finds the start of the reset from the fall of ``link_tx``, which is
       exact only when the fall is off the bit grid, and the specification
       gives no exact offset from the release to the first commit.
   * - K-groups dropped during a soft link reset and probe requests to a port
       in reset are not tested, and loss below a reset port is checked against
       a bound, not an exact count.
     - ``tile_resets_link`` exercises only chip 0's ports (soft reset) and
       chips 3 and 1 (chip reset).
   * - A hit whose edge falls in the first cycle after a chip reset is not
       checked by its stamp.
     - The chip has no upstream port until it is bootstrapped again and its
       local packets are discarded until then, so the hit is checked through
       its ``adc_start``, ``CH_HITS`` and the ``TIME`` register.
   * - ``tile_queue_overflow`` checks the dropping rule only while the
       upstream path is held, with the chip's own hits out of the way before
       the block.
     - There the drops form one run.
   * - No tile test stores a packet that found a full data FIFO at its
       start-of-packet because room appeared before its end.
     - ``tile_queue_overflow`` keeps the data FIFO full, with nothing
       draining, while it checks the drops.
   * - The 4,096-cycle spacing of FIFO_OVERFLOW reports and ``PKT_IN`` of the
       overflowing port are not checked.
     - ``tile_queue_overflow`` checks ``FIFO_OVERFLOW`` and the sum of the
       reports' counts only.
   * - ``PKT_IN`` and ``PKT_OUT`` are checked exactly only on a quiet tile
       with one command at a time, ``KCHAR_OUT`` only against a bound of one
       flow-control character per 128 characters, and ``XOFF_TIME`` is seen
       only at zero.
     - These are the checks of ``tile_modes_counters``, the test of the port
       counters.
   * - The register map of a chip below the root is not read.
     - ``tile_bootstrap_regs`` runs on a single 64-channel chip
       (``tile_1x1``), and the tests on the 2 x 2 tile read back only
       ``ROUTE`` of each chip.
   * - ``tile_modes_counters`` reads the channel counters of channels 0 to 7
       only.
     - It runs on the 2 x 2 tile of 8-channel chips. Counters above channel
       7 are read for chosen channels by the tests on ``tile_1x1``.
   * - The alignment figures of the 4 x 4 and 2 x 10 tiles and of
       ``tile_align`` come from chips built with 8 channels.
     - Alignment does not depend on the channel count, and such a chip
       simulates several times faster.
   * - CI does not run the target runs, which alone use the 2 x 10 tile, or
       ``tile_markers_reset``.
     - They are registered only with ``TILE_TARGETS=1``.
       ``tile_markers_reset`` alone runs about 16.8 million cycles (2,196 s
       of processor time).
   * - The tile reference model reports a drop decision within 100 cycles of
       a head becoming releasable as undecidable, and likewise a state within
       its bands for a buffered record leaving, the sync load edge, the
       trigger age below the root and the trigger slot. The drop-run tests
       keep their hits clear of these bands.
     - The specification gives the merge only an order and a rate, not the
       cycle a head leaves, and gives neither the router's order between
       sources nor the cycles from a sync's arrival to the end of its field
       check.
   * - ``tile_overflow_combined`` lets a head wait at most 30 cycles
       (``fifo_slack``).
     - This lets 8 channels fill the buffer within the 12,544 ticks in which
       nothing is decidable.
   * - For a ``PERIOD`` that is not a power of two the model needs ``PERIOD``
       wider than the sync load range (about 1,740 cycles on the 2 x 2 tile).
     - It takes each sync load cycle from the first firing after it.
   * - The reset branch with such a ``PERIOD`` and a power-of-two firing in
       the load cycle are modelled but not reached by a tile test, and
       ``PERIOD`` = 0 is not run.
     - ``tile_modes_periodic`` and ``tile_periodic_new_period`` each run one
       seed, streaming readout and one channel, the latter on the root only.
   * - ``tile_periodic_new_period`` places each ``PERIOD`` write between two
       ``TIME`` reads and fails when that span holds a firing, and it takes
       the second sync's load edge from the first sync's offset to its
       commit.
     - The model cannot tell which side of a firing a write fell on while
       the source is on, and the specification gives no cycle count from a
       sync's arrival to its load.
   * - The tile model predicts hit-buffer overflow only in
       the tests that ask for it, and passes markers through its hit buffer
       only where a test sets ``buffer_checked``.
     - These are ``tile_buffer_full``, ``tile_buffer_stale`` and the
       ``tile_overflow_*`` and ``tile_markers_*`` tests.
   * - Saturation of a channel run by its span is not tested.
     - A channel run is written within about ``HORIZON`` ticks of its first
       hit, so its span cannot reach 2^17 - 1.
   * - A buffer run saturating by span, a channel run taking a buffer run past
       1023 and a run of exactly 1023 hits are modelled but reached by no
       test.
     - No test builds such a run.
   * - ``tile_buffer_full`` in combined readout (``+combined=1``) is run only
       by hand.
     - It takes about 760,000 more cycles than in triggered readout.
   * - The model cannot place the first drop of ``tile_overflow_stream``, so
       the test checks the runs by a walk and takes the expected ``BUF_DROPS``,
       BUFFER_DROP and RUN_SATURATED counts from the runs it sees.
     - The specification does not give how many decided records wait between
       the banks and the line while the output is held.
   * - ``tile_overflow_combined`` does not catch a wrong sign of the buffer
       run offset.
     - Mutant M014 survives it and is killed only by its own unit test.
   * - Two overflow rules of the interface specification (when a run
       saturates, and one RUN_SATURATED event per run) were settled after
       the design's behaviour was seen.
     - They were decided while the tile model was extended to overflow.
   * - Each outcome of a marker next to a pending buffer run is reached once,
       on one seed, in triggered readout only.
     - ``tile_markers_full`` is the only test of it, and in triggered
       readout a run shows only as a summary's drop count.
   * - A sync marker dropped while the hit buffer keeps four places of
       dropped sync markers is counted at the newest place, ahead of where
       it stood. The hits and drop runs in between are decided stale, or,
       with four such markers, compared in a time base that lacks their
       four jumps and may be tagged wrongly.
     - Four places are kept to bound the logic. Five places at once need
       sync markers dropped at five points of one buffer fill, and no tile
       test builds that case. The unit tests ``buffer_lost_fifth_place``,
       ``matcher_lost_many`` and ``matcher_stale`` reach it, and the tile
       model stops with "not modelled" if a test ever does.
   * - No tile test reaches ``STALE_EPOCH``, so the test-plan bin of that
       error class is excluded.
     - A record is stale only after a fifth place of dropped sync markers
       (see above). The matcher's unit tests check the stale decision, its
       pulse and its counts.
   * - The merge's low-water mark is moved into the current time base by
       the jumps of the three newest sync loads, so it would be moved wrongly
       if four syncs were loaded while it still lies in an older epoch.
     - The merge keeps one time base for each of four epoch ages and closes
       an epoch ``HORIZON`` after its sync, so that takes four syncs within
       about ``HORIZON`` cycles, which no test sends.
   * - While stale records pass the matcher, its read floor stays at the
       last record that was not stale, so triggers retire later than they
       could.
     - The floor must not take a stale record's time, which lacks some
       jumps. Retirement is late, never early.
   * - The matcher's unit tests suspend their summary deadline while a
       stale record waits, and markers counted ahead of their place appear
       only in its directed tests, with four markers ahead only with equal
       jumps of 300.
     - The deadline cannot be placed while the stale record's time lacks
       jumps, and the random tests draw places as the buffer keeps them.
   * - The hit buffer's unit bench sees only the pulse of RUN_SATURATED, not
       its source 63, and its random tests take the places from the records
       that come out.
     - The source is added in the error collector, and the bench does not
       time the refill of the output stage. The tile tests check the source.
   * - The hit buffer's designer bench stops on a buffer run whose count
       reaches 1023, and its overload test bounds the moments at which four
       places were kept only from delivery times.
     - No designer test makes such a run, and the places are checked exactly
       by the verifier's bench.
   * - The tiles run the new tests of syncs during a burst at 8 channels a
       chip only, and the burst target was not run with syncs.
     - The burst target's 20 runs at 64 channels take about 10,000 s.
   * - ``tile_cross_channel_first`` fails and is listed as a known failure.
       With ``HORIZON`` at 3,400 and three syncs within it, the merge's
       checker reports a channel FIFO head of the epoch that ended three
       syncs earlier taken about 1,000 cycles before it was releasable.
     - Seen on the RTL before and after the change to the matcher and hit
       buffer, in the merge, which that change did not touch. Whether the
       merge or its checker is wrong was not settled. No other test sends
       three syncs within one ``HORIZON``.
   * - No passing test has a channel drop run as the record that saturates
       a buffer run pending across four dropped sync markers.
     - It needs a channel FIFO to hold its hits across the four loads, which
       is the case of ``tile_cross_channel_first``. ``buffer_wrap_joiners``
       reaches it at unit level.
   * - The tile model frees a channel FIFO head only at its stamp plus
       ``HORIZON`` + 1, not once the sync that ended its epoch is ``HORIZON``
       old, and it stops with "not modelled" at a fifth place of dropped
       sync markers, judged by the latest cycle a place's record may be read.
     - No tile test depends on the earlier release, and no tile test builds
       a fifth place, so neither has been exercised.
   * - The tile model no longer predicts a stale record, so no tile test
       checks a nonzero ``STALE``.
     - A record is stale only after a fifth place of dropped sync markers.
   * - The tile tests of summaries after dropped sync markers bound each
       summary's arrival by their own figure, a number of packet times past
       ``T + POST + L + PRE + G``.
     - The specification gives no latency for a summary.
   * - ``tile_lost_summaries`` gives the tile model the number of records
       the root's matcher sends while its output is held, counted from the
       chip's own stream, and checks only that it lies between 0 and 8.
     - The specification does not give that number, and the model needs it
       to place the buffer's entries during the hold.
   * - After a dropped sync marker the tile model reads the fine-time format
       of the records that follow from the last sync marker it saw.
     - A dropped sync that also changed ``MODE.fine`` is not tested.
   * - The matcher's unit tests of dropped sync markers require a summary
       within 256 cycles of the decided time passing ``T + POST``.
     - The figure is the testbench's own, because the specification gives
       no latency for a summary.
   * - A stale buffer run is not tested on the tile, and a stale channel
       drop run only in the matcher's unit tests.
     - Both need a fifth place of dropped sync markers.
   * - ``tile_time_marker`` finds the root's sync load edge by a search over
       ``SYNC_BASE``, and the model predicts markers next to a sync load only
       when every load edge in its range gives the same markers, or after that
       search.
     - The specification places the load only relative to the field check.
   * - The 32-bit stamp rebuild of the tile model misses a marker that
       arrives between two compared windows.
     - It uses the last marker seen in a compared window.
   * - Trigger windows across the wrap are tested with the reset ``PRE`` and
       ``POST`` only, and the trigger of age exactly L in that test is
       accepted at the root only.
     - ``tile_time_wrap`` has one window across the wrap in each of triggered
       and combined readout.
   * - The throughput target checks buffer runs only for the root chip and
       the deepest chip.
     - The other 14 chips go to triggered readout, which discards their
       buffers.
   * - No buffer run falls in the throughput target's measured window, so
       its hit share reflects the report rule alone.
     - Runs sit behind the 2,044 records already in the buffer.
   * - The report-rule check of the throughput target assumes that fewer than
       8 of a chip's own packets are held between the packet builder and the
       line, and takes every record in the hit buffer in streaming readout as a
       waiting event packet.
     - It runs only in ``make throughput-target``, outside CI.
   * - Code-density counter saturation at 2^32 - 1 is reached by no test.
     - It needs 2^32 - 1 hits in one bin.
   * - A ``FINE_SELECT`` write within two cycles of a hit is not modelled on
       the tile.
     - The specification lets such a hit be counted under either selection
       (interface specification, Meeting requests).
   * - Tile tests other than ``tile_fine_code_density`` take the whole span
       up to a ``MODE`` write's reply as its window, which on a busy tile can
       leave the model unable to place a periodic firing.
     - Only ``tile_fine_code_density`` closes its ``MODE`` writes with a
       ``TIME`` read that bounds the cycle of the write.
   * - ``tile_fine_wrap`` assumes that its old-epoch hits still wait in the
       channel FIFOs at the sync load. That was not measured.
     - It relies on ``HORIZON`` 2000 against a load at most about 1,300
       cycles after the deepest chip's edges.
   * - The channel bench uses ``HORIZON`` under 8 only without injections.
     - The specification gives no lower limit for ``HORIZON``, below which
       an injection cannot meet its deadline.
   * - The channel bench does not test injections closer than five cycles,
       changes of ``HOLDOFF``, ``SAMPLES`` or the source bits while a channel
       is busy, discriminator edges at clock edges or a reset during a hit
       sequence. It does not check the span of a drop run that crosses a
       sync, and it checks counter events within two cycles of its model.
     - The bench keeps to these bounds around a reference model written
       from the specification alone.
   * - Where an ID comes round with the same flag as its waiting summary, the
       matcher bench could report a false missing summary. No matcher test
       reaches that case.
     - The bench takes the first of the two summaries to leave as the older.
   * - A channel whose self source is off and which takes the cross fan-out
       of its own edge is reached rarely on the tile (once in
       ``tile_modes_cross_only`` on its seed).
     - It needs the edge to come while the channel is busy and the channel
       to be idle again in cycle *n* + 3.
   * - The route change and the failover in flight, and the sync with hits
       in the channel FIFOs, are reached only a few times in the suite.
     - ``tile_route_change`` and ``tile_failover`` reach the first two once
       or twice each, and ``tile_time_wrap`` reaches the sync four times.
   * - Packet types and error classes are counted only for packets a chip
       makes.
     - Only a packet with hop count 0 counts, because every packet a chip
       forwards has had its hop count raised (test plan, Cover points).
   * - That each instance of a covergroup counts its own values is checked
       only by ``cover_instances``, through bins that the two instances
       reach from disjoint values.
     - In Verilator 5.052 ``get_inst_coverage()`` does not compile, and the
       coverage file sums a covergroup's bins over its instances.
   * - In the cycle in which a reply arrives at the packet builder, nothing
       leaves the builder, even with an error report or an event due.
     - The specification gives no cycle for replies, so the builder bench
       requires only that a reply taken earlier leaves first.
   * - Loss markers are not tested at the router unit with a failover, a
       lock loss on the upstream port at a failover, losses before any
       upstream port is chosen, a ``CHIP_ID`` write while a marker waits, or
       ``MODE.delta`` written at random.
     - The router bench's loss tests keep the upstream port fixed or change
       it by a ``ROUTE`` write, and set ``MODE.delta`` at the start or turn
       it off once.
   * - A receiver that loses lock twice within one round trip of the link,
       with a relock in between, can overflow its port's data FIFO while
       ``MODE.delta`` is on.
     - The second lock loss writes a marker into the spare slot that a late
       start of the far end needs. A bounded proof showed it with the lock
       input free (``router_once_delta`` therefore allows no relock).
   * - The router proof of exactly-once delivery (``router_once``) keeps
       ``MODE.delta`` at 0, and ``router_once_delta`` with it free is bounded
       at depth 12 with one late start after XOFF and no relock.
     - With ``MODE.delta`` free and the original environment, bmc fails at
       step 6, where a marker takes the slot of a packet that reserved a
       command slot while its port was upstream.
   * - The bounded proof ``router_once_delta`` is the slowest task of
       ``make formal``: 543 s of processor time and 871 s of wall clock
       beside the tests on eight cores. Beside three layouts it ran past the
       old limit of 900 s and failed once.
     - Each task now has 2,400 s (``FORMAL_TIMEOUT``). A task that runs out
       of time still fails, and the depth of the proof is unchanged.
   * - ``router_link`` and the router property bench keep ``MODE.delta`` at
       0.
     - Their flush-marker and property checks assume release behaviour.
   * - The tile tests check when a pair forms only through the rules that
       always hold (both records untagged, deltas that fit, the bound of 15
       pairs, the sample index, true times), not the cycle of the rule.
     - The tile model cannot know the cycle-level back-pressure. The rule
       itself is checked exactly by the builder benches.
   * - The tile tests get their pairs mostly from multi-sample hits and
       equal stamps, and only ``tile_delta_stream`` reaches a run of 15
       pairs.
     - Single-sample hits more than 127 ticks apart never pair.
   * - The delta loss tests check that the markers' counts cover the growth
       of ``CRC_ERR`` and ``ABORT``, not an exact total, and
       ``tile_delta_failover`` allows every record of the moved chip to be
       lost during its window.
     - Lost start-of-packets and lock losses also count in markers, and the
       records lost at the cut line are not predicted one by one.
   * - ``tile_delta_port_reset`` does not make the child lose lock, so no
       failover happens in it.
     - Its 64-cycle soft reset of the parent's port is shorter than the
       child's loss of lock. ``tile_delta_failover`` covers a failover.
   * - The tile model's check that the samples of a hit arrive in order is
       relaxed for records that a test allows to be lost.
     - A later sample may then arrive without its earlier sample.
   * - ``nbk_router_data_fifo`` repeats the pointer and occupancy logic of
       ``nbk_fifo``.
     - It adds a write path into its newest entry, and the common FIFO was
       left as it is for its other users.
   * - Mutant row M059 is waived as equivalent.
     - Its line writes ``HOP_ZERO``, which is 0, into a field of the pair
       header that the line above has already cleared.
   * - Replies are matched by chip and register address, so a stray reply that
       arrives while a command for the same chip and register is open is
       taken as its reply and the failure names the other one.
     - The command tasks of the tile bench match replies that way (test
       plan, Replies at the controller).
   * - A reply that arrives after the end of a test's final wait (3,000
       cycles plus 600 a hop) is not seen.
     - The test ends there.
   * - ``in_subtree`` of the tile tests walks the parents without a bound.
     - Verilator 5.052 miscompiled the bench's snake builder into a loop of
       parents, which hung ``tile_long_route`` in zero simulated time, out of
       the cycle watchdog's reach. The other parent walks are now bounded.
   * - The testbench cannot reach into a chip by a hierarchical reference.
     - The tile benches build the chip once per channel count as a Verilator
       hierarchical block.
   * - Verilator's ``IMPURE`` warning is waived for the tile benches.
     - The test tasks are kept out of line and use the bench's variables. They
       run only from initial processes.
   * - A tile bench takes about 500 s of processor time to build (about 700 s
       built for coverage).
     - The chip library also compiles the tile model's classes, which it
       does not use.
   * - The logs of only five tile tests have been compared between the
       hierarchical and the flat build of the chip in the tile benches.
     - Those five gave the same logs and coverage counts, and the other tile
       tests pass on the changed benches.
   * - The front-end model can write a log of gigabytes from one faulty
       stimulus.
     - It reports an error in every cycle for a pulse asked for in the past.
   * - The processor time that ``make ci`` prints leaves out a simulator
       killed at a mutant copy's time limit.
     - It counts only processes that its recipe waited for.
   * - The optimization level of each unit bench (-O0, -O1 for the channel
       and timing benches) may not give the least processor time on an idle
       machine, and -O1 or -Os was not measured for some benches whose tests
       take under 10 s.
     - The levels were chosen from a coverage run on a loaded machine, where
       ``link_tb``, ``builder_design`` and ``link_design`` came out nearly
       even.
   * - The merge proof is bounded at depth 11.
     - Two PDR attempts at 8-bit time (4 and 2 live channels) were undecided
       after about 6 and 10 minutes.
   * - The merge proof assumes that a new head is less than a quarter of the
       time range old.
     - A stamp half the range away compares older both ways.
   * - The matcher proof is unbounded only at reduced sizes and without sync.
     - A PDR attempt without the added invariants was undecided after 329 s
       of engine time.
   * - The matcher proof does not catch a hit lost with no later hit leaving.
     - It marks two hits of the solver's choice and proves that each leaves at
       most once and never ahead of an earlier one.
   * - The lowest-matching-ID rule is checked only by concurrent assertions
       in simulation, up to the first sync, over the last two triggers per
       slot.
     - At the reduced size a bounded check did not finish frame 7, the first
       in which a judged hit can leave, in 2 to 10 minutes with abc bmc3,
       btormc or smtbmc.
   * - Router order and progress are not proved with commands, soft link
       resets, weights above 2 or a far end that starts more than 2 packets
       after XOFF.
     - The router proof excludes these, at its small sizes (4-packet FIFOs,
       XOFF at 2, XON at 1).
   * - Hold releases faster than one round of the round-robin can postpone a
       router FIFO head without limit.
     - The local reply that leads after a release moves the round-robin to
       the local input, so the progress bound restarts at each release.
   * - The split of the configuration unit into its command pipeline and its
       register file was shown equivalent by Yosys ``equiv_induct`` only.
     - eqy's partition step did not finish within 25 minutes.
   * - The lowest-ID tests run live IDs more than eight apart and across
       ID 127, but never live IDs that span 128 or more, and the matcher's
       check that stage 4 picks exactly one matching slot rests on the
       argument that a hit's matching and oldest live slots cannot retire
       while it waits there.
     - ``matcher_spread`` draws skipped IDs of up to 12 at random, and the
       check runs in simulation only. ``tile_tags_lowest_id`` runs on the
       root chip alone with TRIGs 200 cycles apart.
   * - ``matcher_spread`` never reaches a hit for which the order of
       acceptance and the order of IDs differ.
     - Only the directed case of a full turn of the ID ring in
       ``matcher_lowest_id`` and ``tile_tags_lowest_id`` reaches it.
   * - ``tile_flush_link_reset`` checks that the flush marker goes ahead of
       every other packet only as no other packet on the old port, and it
       runs one seed, one leaf chip and one failover mask. Clearing hold by
       the old parent's ``FIFO_LEVEL`` is not run after such a failover.
     - The leaf chip's ``COMMAND_MASK`` is empty, so nothing else is routed
       to that port. Its bound of 1,000 cycles on the marker's start is the
       testbench's own.
   * - The tile model counts a test's extra ``adc_done`` pulses only where
       they fall outside a conversion of their channel, and its cross and
       periodic starts loop over 64 channels at every chip width.
     - The ``tile_errors_*`` tests place their pulses outside conversions and
       enable only the chip's own channels.
   * - The ``tile_errors_*`` tests check the sum of a class's report counts
       and that one report spans more than one cycle's events, not how the
       events split between reports, and no count of theirs saturates at
       ``FFFF``.
     - The split depends on when the first report leaves.
   * - The tile model's buffer run takes the last stamp of the record that
       joins it, not the later of the two, and ``buffer_fold_run`` accepts a
       range of ``BUFFER_DROP`` pulses for joining channel runs.
     - No test joins a hit after a channel run with a longer span. The
       ``buffer_epoch_*`` tests check exactly one pulse per channel run.
   * - The matcher and review designer benches drive the 48-bit error count
       bus of release 1.0 into the wider ports.
     - They tie it to zero, which the existing width waiver of those benches
       extends.
