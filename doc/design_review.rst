Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan. Each row is a case they worked through that
broke the plan, the fix now in the design, and the test or run that covers
it. A second review of the plan added rows 14 to 19. "Not yet" means the
covering test does not exist yet, and the README lists it.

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
     - ``timing_design_smoke`` (duplicate and skipped IDs), ``matcher_random`` (missed summaries). The tile test with flipped TRIG fields and a route change is not yet written.
   * - 2
     - A sync held back until the previous epoch drains leaves one chip in
       the old time base for thousands of ticks while its neighbours have
       loaded, and the 16-bit residence count can wrap during the wait.
     - high
     - A sync is applied at once. Epochs have two bits, the merge releases
       older epochs first, and the matcher converts older-epoch records by
       the Δ of up to three pending syncs. A fourth flags the oldest records
       as stale.
     - ``merge_markers``, ``matcher_sync``, ``matcher_stale``, ``tile_sync_pending`` (hits pending across two close syncs on the 2 x 2 tile).
   * - 3
     - A channel drop run ordered by its last stamp is decided after a
       trigger whose window held some of its hits has retired, so that
       summary misses them.
     - high
     - Runs are ordered by their first stamp and decided when their last
       stamp is decidable. A trigger retires only when the decided time,
       which includes the oldest undecided record, passes T + POST.
     - ``matcher_dropruns``, ``review_drop_run_room``. The tile case with four-sample hits is not yet written.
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
     - ``merge_markers``. The chip-level cross-trigger burst is not yet written.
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
     - ``merge_backlog`` (one record per cycle). The 1,800-hit burst is not yet run.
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
